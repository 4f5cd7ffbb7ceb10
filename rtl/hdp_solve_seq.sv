// Microcode sequencer of the solver: states, loop nest and element counters.
module hdp_solve_seq
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
#(
    parameter int unsigned POLY_ORDER = 5,
    parameter int unsigned MEMORY_DEPTH = 3,
    parameter int unsigned LUT_NODES = 32,
    parameter int unsigned CROSS_TERMS = 2,
    parameter int unsigned ITER_W = 9
) (
    input logic clk,
    input logic rst_n,

    input  logic         job_req,
    input  hdp_job_e     job_kind,
    input  logic         job_abort,
    input  logic  [COEF_INDEX_W-1:0] coefs_dec,  // n - 1 of the running job
    output logic         job_start,
    output logic         cancel,
    output logic         done,
    output hdp_status_e  status,
    output solve_state_e state,
    output uinstr_t      ui,

    input logic            outstanding_zero,  // every issued FMA has written its result
    input logic            pass_finished,
    input logic            pass_pending,
    input logic            flag_singular,
    input logic            flag_rose,
    input logic            run_verify,
    input hdp_solve_mode_e run_mode,
    input logic            run_no_terms,

    output logic signed [BOUND_W-1:0] loop_i,
    output logic signed [BOUND_W-1:0] loop_j,
    output logic signed [BOUND_W-1:0] loop_k,
    output logic signed [BOUND_W-1:0] k_first,
    output logic                      i_active,
    output logic        [        5:0] node,
    output logic        [        1:0] tap,

    output logic [ITER_W-1:0] move_index,
    output logic [       5:0] move_node,
    output logic [       1:0] move_tap,
    output logic [NODE_W-1:0] load_index,
    output logic [NODE_W-1:0] store_index,
    output logic              table_replica,
    output logic              table_lut,
    output logic              table_cross,
    output logic              table_last,  // last read of a TABLE instruction
    output logic              pass_start,
    output logic              load_pending,
    output logic              store_rd_en,
    output logic              store_wr_en,
    output logic              lms_start,
    input  logic              lms_finished
);

  localparam int unsigned NUM_COEFS = POLY_ORDER * MEMORY_DEPTH;
  localparam int unsigned CROSS_POWERS = POLY_ORDER * CROSS_TERMS;  // cx(l, j) of the conversion
  localparam int unsigned STORED_COEFS = NUM_COEFS + (POLY_ORDER - 1) * CROSS_TERMS;
  localparam int unsigned PAD_CYCLES = WRITE_AFTER_ISSUE + 1;  // a read then sees the last write

  typedef logic signed [BOUND_W-1:0] bound_t;

  // MICROCODE
  logic [UPC_W-1:0] upc;
  logic [UPC_W-1:0] upc_solve;
  logic [UPC_W-1:0] upc_lms;
  uinstr_t rom_instr;

  hdp_solve_ucode #(
      .CROSS(CROSS_TERMS > 0)
  ) u_ucode (
      .upc(upc),
      .instr(rom_instr),
      .upc_solve(upc_solve),
      .upc_lms(upc_lms)
  );

  // LOOP NEST
  logic [ITER_W-1:0] slot;

  function automatic bound_t bound_value(input bound_e sel, input bound_t j, input bound_t k);
    unique case (sel)
      BD_ZERO: bound_value = '0;
      BD_J: bound_value = j;
      BD_J_INC: bound_value = j + 1'b1;
      BD_J_DEC: bound_value = j - 1'b1;
      BD_K_INC: bound_value = k + 1'b1;
      BD_N_DEC: bound_value = bound_t'(coefs_dec);
      BD_KM_DEC: bound_value = ui.xterm ? bound_t'(CROSS_POWERS - 1) : bound_t'(NUM_COEFS - 1);
      BD_KO_DEC: bound_value = bound_t'(POLY_ORDER - 1);
      BD_KO_SUB2: bound_value = bound_t'(POLY_ORDER - 2);
      BD_NODES:
      bound_value = bound_t'(POLY_NODES * (ui.xterm ? CROSS_TERMS : MEMORY_DEPTH) - 1);
      BD_ONE: bound_value = bound_t'(1);
      BD_LUT_DEC: bound_value = bound_t'(LUT_NODES - 1);
      default: bound_value = '0;
    endcase
  endfunction

  bound_t k_last;
  bound_t k_next;
  bound_t i_first_now;
  bound_t i_first_next;
  bound_t i_last;
  logic   k_empty;
  logic   k_final;
  logic   pass_over;

  always_comb begin
    k_first = bound_value(ui.k_down ? ui.k_hi : ui.k_lo, loop_j, loop_k);
    k_last = bound_value(ui.k_down ? ui.k_lo : ui.k_hi, loop_j, loop_k);
    k_empty = ui.k_down ? (k_first < k_last) : (k_first > k_last);
    k_final = loop_k == k_last;
    k_next = ui.k_down ? loop_k - 1'b1 : loop_k + 1'b1;
    i_first_now = bound_value(ui.i_lo, loop_j, k_first);
    i_first_next = bound_value(ui.i_lo, loop_j, k_next);
    i_last = bound_value(ui.i_hi, loop_j, loop_k);
    i_active = loop_i <= i_last;
    pass_over = !i_active && !(ui.pad && (slot < ITER_W'(PAD_CYCLES)));
  end

  // STATE MACHINE
  logic move_last;
  logic branch_taken;

  assign cancel = job_abort && !(state inside {SS_IDLE, SS_ABORT});
  assign store_rd_en = (state == SS_LOAD) && !cancel;
  assign table_last = (state == SS_TABLE) && move_last;
  assign job_start = job_req && (state == SS_IDLE);

  always_comb begin
    if (ui.lut) move_last = move_index == ITER_W'(LUT_NODES - 1);
    else if (state inside {SS_LOAD, SS_STORE}) move_last = move_index == ITER_W'(STORED_COEFS - 1);
    else if (ui.xterm) move_last = move_index == ITER_W'(POLY_NODES * CROSS_TERMS - 1);
    else move_last = move_index == ITER_W'(POLY_NODES * MEMORY_DEPTH - 1);
    unique case (ui.branch)
      BR_SINGULAR: branch_taken = flag_singular;
      BR_ROSE: branch_taken = flag_rose;
      BR_NOT_VERIFY: branch_taken = !run_verify;
      BR_ILA: branch_taken = run_mode == MODE_ILA;
      BR_NO_TERMS: branch_taken = run_no_terms;
      default: branch_taken = 1'b1;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SS_IDLE;
      upc <= '0;
      done <= 1'b0;
      status <= ST_OK;
      pass_start <= 1'b0;
      load_pending <= 1'b0;
      store_wr_en <= 1'b0;
      lms_start <= 1'b0;
    end else begin
      done <= 1'b0;
      pass_start <= 1'b0;
      lms_start <= 1'b0;
      load_pending <= store_rd_en;
      store_wr_en <= state == SS_STORE;

      if (cancel) begin
        state <= SS_ABORT;
        load_pending <= 1'b0;
        store_wr_en <= 1'b0;
      end else begin
        unique case (state)
          SS_IDLE: begin
            if (job_req) begin
              unique case (job_kind)
                JOB_SOLVE: begin
                  upc   <= upc_solve;
                  state <= SS_DECODE;
                end
                JOB_EP: begin
                  upc   <= '0;
                  state <= SS_DECODE;
                end
                JOB_LMS: begin
                  upc   <= upc_lms;
                  state <= SS_DECODE;
                end
                default: begin
                  status <= ST_BAD_COMMAND;
                  state  <= SS_FINISH;
                end
              endcase
            end
          end

          SS_DECODE: begin
            unique case (rom_instr.kind)
              UK_VEC: state <= SS_LOOP_START;
              UK_JSET: upc <= upc + 1'b1;
              UK_JNEXT, UK_BRANCH: ;
              UK_PASS: begin
                pass_start <= 1'b1;
                state <= SS_PASS;
              end
              UK_LOAD: state <= SS_LOAD;
              UK_TABLE: state <= SS_TABLE;
              UK_STORE: state <= SS_STORE;
              UK_LMS: begin
                lms_start <= 1'b1;
                state <= SS_LMS;
              end
              default: begin
                unique case (rom_instr.kind)
                  UK_DONE_SINGULAR: status <= ST_SINGULAR;
                  UK_DONE_ROLLED_BACK: status <= ST_ROLLED_BACK;
                  default: status <= ST_OK;
                endcase
                state <= SS_FINISH;
              end
            endcase
            if (rom_instr.kind == UK_BRANCH || rom_instr.kind == UK_JNEXT) state <= SS_DRAIN;
          end

          SS_LOOP_START: state <= k_empty ? SS_DRAIN : SS_ISSUE;

          SS_ISSUE: if (pass_over && k_final) state <= SS_DRAIN;

          SS_DRAIN: begin
            if (outstanding_zero) begin
              state <= SS_DECODE;
              if (ui.kind == UK_BRANCH && branch_taken) upc <= ui.target;
              else if (ui.kind == UK_JNEXT && ui.flag && (loop_j != 0)) upc <= ui.target;
              else if (ui.kind == UK_JNEXT && !ui.flag && (loop_j != bound_t'(coefs_dec)))
                upc <= ui.target;
              else upc <= upc + 1'b1;
            end
          end

          SS_PASS: if (pass_finished) state <= SS_DRAIN;

          SS_LOAD: if (move_last) state <= SS_DRAIN;

          SS_TABLE: if (move_last) state <= SS_DRAIN;

          SS_STORE: if (move_last) state <= SS_DRAIN;

          SS_LMS: if (lms_finished) state <= SS_DRAIN;

          SS_FINISH: begin
            done  <= 1'b1;
            state <= SS_IDLE;
          end

          // An aborted job ends only once its accepted pass has returned and its FMA results are
          // written, because the stream of that pass still reads the capture memories.
          SS_ABORT: begin
            if (!pass_pending && outstanding_zero) begin
              done   <= 1'b1;
              status <= ST_FAULT;
              state  <= SS_IDLE;
            end
          end

          default: state <= SS_IDLE;
        endcase
      end
    end
  end

  // Table writes drain two cycles after the last read, within the drain wait of the next
  // instruction, which waits on nothing else after TABLE.
  always_ff @(posedge clk) begin
    if (state == SS_DECODE) ui <= rom_instr;
    if (state == SS_DECODE && rom_instr.kind == UK_TABLE) begin
      table_replica <= rom_instr.flag;
      table_lut <= rom_instr.lut;
      table_cross <= rom_instr.xterm;
    end
    load_index  <= move_index[NODE_W-1:0];
    store_index <= move_index[NODE_W-1:0];
  end

  // LOOP AND ELEMENT COUNTERS
  // A cross conversion steps its taps over the cross terms.
  logic [1:0] tap_last;

  assign tap_last = ui.xterm ? 2'(CROSS_TERMS - 1) : 2'(MEMORY_DEPTH - 1);

  always_ff @(posedge clk) begin
    if (state == SS_DECODE && rom_instr.kind == UK_JSET) begin
      loop_j <= rom_instr.flag ? bound_t'(coefs_dec) : '0;
    end else if (state == SS_DRAIN && outstanding_zero && ui.kind == UK_JNEXT) begin
      if (ui.flag && (loop_j != 0)) loop_j <= loop_j - 1'b1;
      else if (!ui.flag && (loop_j != bound_t'(coefs_dec))) loop_j <= loop_j + 1'b1;
    end

    if (state == SS_LOOP_START) begin
      loop_k <= k_first;
      loop_i <= i_first_now;
      slot <= '0;
      node <= '0;
      tap <= '0;
    end else if (state == SS_ISSUE) begin
      if (pass_over) begin
        loop_k <= k_next;
        loop_i <= i_first_next;
        slot <= '0;
        node <= '0;
        tap <= '0;
      end else begin
        slot <= slot + 1'b1;
        if (i_active) begin
          loop_i <= loop_i + 1'b1;
          if (tap == tap_last) begin
            tap  <= '0;
            node <= node + 1'b1;
          end else begin
            tap <= tap + 1'b1;
          end
        end
      end
    end

    if (state == SS_DECODE) begin
      move_index <= '0;
      move_node  <= '0;
      move_tap   <= '0;
    end else if (state == SS_LOAD || state == SS_TABLE || state == SS_STORE) begin
      move_index <= move_index + 1'b1;
      if (move_tap == tap_last) begin
        move_tap  <= '0;
        move_node <= move_node + 1'b1;
      end else begin
        move_tap <= move_tap + 1'b1;
      end
    end
  end

endmodule
