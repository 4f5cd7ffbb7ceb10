// Sample FIFO, block requests and frame schedule of the solver's LMS update loop.
module hdp_solve_lms
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                 start,    // pulse, the update loop instruction begins
    input  logic                 cancel,
    input  logic [CAP_LEN_W-1:0] len,
    input  logic [          7:0] sweeps,
    input  logic [          5:0] mu_exp,
    output logic                 finished, // pulse, every operation of the loop is issued

    // block requests through hdp_solve_pass
    output logic                 block_start,
    output logic [CAP_LEN_W-1:0] block_first,
    output logic [CAP_LEN_W-1:0] block_count,
    input  logic                 block_busy,

    input logic            sample_valid,
    input hdp_lms_sample_t sample,

    // one complex FMA per cycle at most, registered, in the issue cycle
    output logic                        issue,
    output logic        [WS_ADDR_W-1:0] addr_a,
    output logic        [WS_ADDR_W-1:0] addr_b,
    output logic        [WS_ADDR_W-1:0] addr_c,
    output logic        [WS_ADDR_W-1:0] addr_d,
    output logic                        a_sample,    // operand from the sample, not the store
    output logic                        b_sample,
    output logic                        c_sample,
    output hdp_cfloat_t                 value_a,
    output hdp_cfloat_t                 value_b,
    output hdp_cfloat_t                 value_c,
    output logic                        a_conj,
    output logic                        b_neg,
    output logic                        table_read,  // T0 or T1, reads D before recent updates land
    output logic                        update,      // U0 or U1, read-modify-write of D

    // for the bound checker
    output logic pop,
    output logic fifo_empty,
    output logic fifo_full
);

  localparam int unsigned FIFO_DEPTH = 2 * LMS_BLOCK;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned SLOT_W = $clog2(LMS_FRAME);
  localparam int unsigned AGES = 5;  // frames from T0 to U1 of one sample
  localparam logic [SLOT_W-1:0] SLOT_POP = SLOT_W'(LMS_FRAME - 4);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(LMS_FRAME - 1);
  localparam logic [SLOT_W-1:0] SLOT_END = SLOT_W'(7);  // slot after the last issue of a frame
  localparam logic [7:0] BIAS_Q15 = 8'd112;  // exponent field of 2^-15 before the leading one
  localparam logic [7:0] BIAS_Q12 = 8'd115;
  localparam logic [WS_COL_W-1:0] RING_T0 = 6'd0;
  localparam logic [WS_COL_W-1:0] RING_T1 = 6'd4;
  localparam logic [WS_COL_W-1:0] RING_E1 = 6'd8;
  localparam logic [WS_COL_W-1:0] RING_E = 6'd12;
  localparam logic [WS_COL_W-1:0] RING_G = 6'd16;

  typedef enum logic [1:0] {
    LP_IDLE,
    LP_FILL,
    LP_RUN
  } phase_e;

  typedef logic [LMS_RING_W-1:0] tag_t;

  // One sample of the loop in binary32
  typedef struct packed {
    hdp_cfloat_t x;
    hdp_cfloat_t xm;
    hdp_cfloat_t e0;
    logic [FP_W-1:0] w0;
    logic [FP_W-1:0] w1;
    logic [NODE_W-1:0] node;
    tag_t tag;
  } lms_value_t;

  typedef struct packed {
    hdp_cfloat_t x;
    hdp_cfloat_t e0;
    logic [FP_W-1:0] w0;
    logic [FP_W-1:0] w1;
    logic [NODE_W-1:0] node;
    tag_t tag;
  } converted_t;

  phase_e phase;
  logic   active;

  assign active = phase != LP_IDLE;

  // Exact conversion of a signed integer to binary32, scaled by the bias of the exponent field.
  function automatic logic [FP_W-1:0] to_float(input logic signed [LMS_ERROR_W:0] value,
                                               input logic [7:0] bias);
    logic sign;
    logic [LMS_ERROR_W:0] magnitude;
    logic [4:0] top;
    /* verilator lint_off UNUSEDSIGNAL */  // the leading one is implicit
    logic [23:0] mantissa;
    /* verilator lint_on UNUSEDSIGNAL */
    sign = value < 0;
    magnitude = sign ? -value : value;
    top = '0;
    for (int bit_index = 0; bit_index <= LMS_ERROR_W; bit_index++) begin
      if (magnitude[bit_index]) top = 5'(bit_index);
    end
    mantissa = 24'(magnitude) << (5'd23 - top);
    if (magnitude == '0) to_float = FLOAT_ZERO;
    else to_float = {sign, bias + 8'(top), mantissa[22:0]};
  endfunction

  // XM = X 2^-e by the exponent alone, which stays normal because a non-zero part of X is at least
  // 2^-15 and e is at most 31.
  function automatic logic [FP_W-1:0] scale_down(input logic [FP_W-1:0] value,
                                                 input logic [5:0] exponent);
    if (value[30:0] == '0) scale_down = value;
    else scale_down = {value[31], value[30:23] - 8'(exponent), value[22:0]};
  endfunction

  // SAMPLE FIFO
  hdp_lms_sample_t fifo_mem[FIFO_DEPTH];
  logic [FIFO_PTR_W-1:0] wr_ptr;
  logic [FIFO_PTR_W-1:0] rd_ptr;
  logic [FIFO_PTR_W:0] fifo_count;
  logic push;

  assign push = sample_valid && active;
  assign fifo_empty = fifo_count == '0;
  assign fifo_full = fifo_count == (FIFO_PTR_W + 1)'(FIFO_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fifo_count <= '0;
    end else if (start || cancel) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      fifo_count <= '0;
    end else begin
      if (push) wr_ptr <= wr_ptr + 1'b1;
      if (pop) rd_ptr <= rd_ptr + 1'b1;
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(push) - (FIFO_PTR_W + 1)'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) fifo_mem[wr_ptr] <= sample;
  end

  // BLOCK REQUESTS
  logic [CAP_LEN_W-1:0] request_next;  // first sample of the next block in its sweep
  logic [7:0] request_sweeps;  // sweeps with blocks still to request
  logic [CAP_LEN_W-1:0] request_rest;
  logic [FIFO_PTR_W:0] first_count;  // samples of the first block
  logic block_start_q;

  always_comb begin
    request_rest = len - request_next;
    block_count = (request_rest > CAP_LEN_W'(LMS_BLOCK)) ? CAP_LEN_W'(LMS_BLOCK) : request_rest;
    block_first = request_next;
    block_start = active && !cancel && (request_sweeps != '0) && !block_busy && !block_start_q &&
        (fifo_count <= (FIFO_PTR_W + 1)'(LMS_BLOCK));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block_start_q <= 1'b0;
    end else begin
      block_start_q <= block_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_next <= '0;
      request_sweeps <= '0;
      first_count <= '0;
    end else if (start) begin
      request_next <= '0;
      request_sweeps <= sweeps;
      first_count <= (len > CAP_LEN_W'(LMS_BLOCK)) ? (FIFO_PTR_W + 1)'(LMS_BLOCK) :
          (FIFO_PTR_W + 1)'(len);
    end else if (block_start) begin
      if (block_count == request_rest) begin
        request_next   <= '0;
        request_sweeps <= request_sweeps - 1'b1;
      end else begin
        request_next <= request_next + block_count;
      end
    end
  end

  // FRAME COUNTERS
  logic [SLOT_W-1:0] slot;
  logic [CAP_LEN_W-1:0] pop_next;  // analysis index of the next sample to pop
  logic [7:0] pop_sweeps;  // sweeps with samples still to pop
  logic popped_all;
  logic [AGES-1:0] age_valid;
  logic frame_end;
  logic loop_done;
  tag_t pop_tag;

  assign pop = (phase == LP_RUN) && (slot == SLOT_POP) && !popped_all;
  assign frame_end = slot == SLOT_LAST;
  assign loop_done = (phase == LP_RUN) && (slot == SLOT_END) && popped_all &&
      (age_valid[AGES-2:0] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= LP_IDLE;
      finished <= 1'b0;
    end else begin
      finished <= 1'b0;
      if (cancel) begin
        phase <= LP_IDLE;
      end else begin
        unique case (phase)
          LP_IDLE: if (start) phase <= LP_FILL;
          LP_FILL: if (fifo_count >= first_count) phase <= LP_RUN;
          LP_RUN: begin
            if (loop_done) begin
              phase <= LP_IDLE;
              finished <= 1'b1;
            end
          end
          default: phase <= LP_IDLE;
        endcase
      end
    end
  end

  // The loop starts at the pop slot of a frame that issues nothing, so sample 0 is converted in
  // time for slot 0 of frame 0.
  always_ff @(posedge clk) begin
    if (!rst_n || (phase != LP_RUN)) begin
      slot <= SLOT_POP;
      pop_next <= '0;
      pop_sweeps <= sweeps;
      popped_all <= 1'b0;
      pop_tag <= '0;
    end else begin
      slot <= frame_end ? '0 : slot + 1'b1;
      if (pop) begin
        pop_tag <= pop_tag + 1'b1;
        if (pop_next == len - 1'b1) begin
          pop_next   <= '0;
          pop_sweeps <= pop_sweeps - 1'b1;
          popped_all <= pop_sweeps == 8'd1;
        end else begin
          pop_next <= pop_next + 1'b1;
        end
      end
    end
  end

  // CONVERSION
  hdp_lms_sample_t raw;
  tag_t raw_tag;
  logic raw_valid;
  converted_t converted;
  logic converted_valid;
  lms_value_t next;
  logic next_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_valid <= 1'b0;
      converted_valid <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      raw_valid <= pop;
      converted_valid <= raw_valid;
      next_valid <= converted_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      raw <= fifo_mem[rd_ptr];
      raw_tag <= pop_tag;
    end
    converted.x.re <= to_float((LMS_ERROR_W + 1)'(raw.x_i), BIAS_Q15);
    converted.x.im <= to_float((LMS_ERROR_W + 1)'(raw.x_q), BIAS_Q15);
    converted.e0.re <= to_float((LMS_ERROR_W + 1)'(raw.e_i), BIAS_Q15);
    converted.e0.im <= to_float((LMS_ERROR_W + 1)'(raw.e_q), BIAS_Q15);
    converted.w1 <= to_float((LMS_ERROR_W + 1)'(signed'({1'b0, raw.frac})), BIAS_Q12);
    converted.w0 <= to_float(
        (LMS_ERROR_W + 1)'(signed'({1'b0, (FRAC_W + 1)'(1 << FRAC_W) - raw.frac})), BIAS_Q12
    );
    converted.node <= raw.node;
    converted.tag <= raw_tag;
    next <= '{
        x: converted.x,
        xm: '{im: scale_down(converted.x.im, mu_exp), re: scale_down(converted.x.re, mu_exp)},
        e0: converted.e0,
        w0: converted.w0,
        w1: converted.w1,
        node: converted.node,
        tag: converted.tag
    };
  end

  // SAMPLES IN FLIGHT
  // Age k holds the sample whose step of frame offset k issues in this frame.
  lms_value_t [AGES-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n || (phase != LP_RUN)) begin
      age_valid <= '0;
    end else if (frame_end) begin
      age_valid <= {age_valid[AGES-2:0], next_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (frame_end) age <= {age[AGES-2:0], next};
  end

  // SLOT DECODE
  function automatic logic [WS_ADDR_W-1:0] ring(input logic [WS_COL_W-1:0] base, input tag_t tag);
    ring = {ROW_LMS_RING, base + WS_COL_W'(tag)};
  endfunction

  function automatic logic [WS_ADDR_W-1:0] table_node(input logic [NODE_W-1:0] index,
                                                      input logic right);
    table_node = {ROW_LMS_D, index} + WS_ADDR_W'(right);
  endfunction

  function automatic hdp_cfloat_t real_value(input logic [FP_W-1:0] value);
    real_value = '{im: FLOAT_ZERO, re: value};
  endfunction

  logic slot_valid;
  logic [WS_ADDR_W-1:0] slot_addr_a;
  logic [WS_ADDR_W-1:0] slot_addr_b;
  logic [WS_ADDR_W-1:0] slot_addr_c;
  logic [WS_ADDR_W-1:0] slot_addr_d;
  logic slot_a_sample;
  logic slot_b_sample;
  logic slot_c_sample;
  hdp_cfloat_t slot_value_a;
  hdp_cfloat_t slot_value_b;
  hdp_cfloat_t slot_value_c;
  logic slot_a_conj;
  logic slot_b_neg;
  logic slot_table_read;
  logic slot_update;

  always_comb begin
    slot_valid = 1'b0;
    slot_addr_a = '0;
    slot_addr_b = '0;
    slot_addr_c = '0;
    slot_addr_d = '0;
    slot_a_sample = 1'b1;
    slot_b_sample = 1'b1;
    slot_c_sample = 1'b1;
    slot_value_a = '0;
    slot_value_b = '0;
    slot_value_c = '0;
    slot_a_conj = 1'b0;
    slot_b_neg = 1'b0;
    slot_table_read = 1'b0;
    slot_update = 1'b0;
    unique case (slot)
      // T0 = cfma(D[i], W0, 0)
      5'd0: begin
        slot_valid = age_valid[0];
        slot_a_sample = 1'b0;
        slot_addr_a = table_node(age[0].node, 1'b0);
        slot_value_b = real_value(age[0].w0);
        slot_addr_d = ring(RING_T0, age[0].tag);
        slot_table_read = 1'b1;
      end
      // T1 = cfma(D[i+1], W1, 0)
      5'd1: begin
        slot_valid = age_valid[0];
        slot_a_sample = 1'b0;
        slot_addr_a = table_node(age[0].node, 1'b1);
        slot_value_b = real_value(age[0].w1);
        slot_addr_d = ring(RING_T1, age[0].tag);
        slot_table_read = 1'b1;
      end
      // E1 = cfma(X, -T0, E0)
      5'd2: begin
        slot_valid = age_valid[1];
        slot_value_a = age[1].x;
        slot_b_sample = 1'b0;
        slot_addr_b = ring(RING_T0, age[1].tag);
        slot_b_neg = 1'b1;
        slot_value_c = age[1].e0;
        slot_addr_d = ring(RING_E1, age[1].tag);
      end
      // E = cfma(X, -T1, E1)
      5'd3: begin
        slot_valid = age_valid[2];
        slot_value_a = age[2].x;
        slot_b_sample = 1'b0;
        slot_addr_b = ring(RING_T1, age[2].tag);
        slot_b_neg = 1'b1;
        slot_c_sample = 1'b0;
        slot_addr_c = ring(RING_E1, age[2].tag);
        slot_addr_d = ring(RING_E, age[2].tag);
      end
      // G = cfma(conj(XM), E, 0)
      5'd4: begin
        slot_valid = age_valid[3];
        slot_value_a = age[3].xm;
        slot_a_conj = 1'b1;
        slot_b_sample = 1'b0;
        slot_addr_b = ring(RING_E, age[3].tag);
        slot_addr_d = ring(RING_G, age[3].tag);
      end
      // D[i] = cfma(G, W0, D[i])
      5'd5: begin
        slot_valid = age_valid[4];
        slot_a_sample = 1'b0;
        slot_addr_a = ring(RING_G, age[4].tag);
        slot_value_b = real_value(age[4].w0);
        slot_c_sample = 1'b0;
        slot_addr_c = table_node(age[4].node, 1'b0);
        slot_addr_d = table_node(age[4].node, 1'b0);
        slot_update = 1'b1;
      end
      // D[i+1] = cfma(G, W1, D[i+1])
      5'd6: begin
        slot_valid = age_valid[4];
        slot_a_sample = 1'b0;
        slot_addr_a = ring(RING_G, age[4].tag);
        slot_value_b = real_value(age[4].w1);
        slot_c_sample = 1'b0;
        slot_addr_c = table_node(age[4].node, 1'b1);
        slot_addr_d = table_node(age[4].node, 1'b1);
        slot_update = 1'b1;
      end
      default: ;
    endcase
  end

  // ISSUE REGISTERS
  always_ff @(posedge clk) begin
    if (!rst_n) issue <= 1'b0;
    else issue <= (phase == LP_RUN) && !cancel && slot_valid;
  end

  always_ff @(posedge clk) begin
    addr_a <= slot_addr_a;
    addr_b <= slot_addr_b;
    addr_c <= slot_addr_c;
    addr_d <= slot_addr_d;
    a_sample <= slot_a_sample;
    b_sample <= slot_b_sample;
    c_sample <= slot_c_sample;
    value_a <= slot_value_a;
    value_b <= slot_value_b;
    value_c <= slot_value_c;
    a_conj <= slot_a_conj;
    b_neg <= slot_b_neg;
    table_read <= slot_table_read;
    update <= slot_update;
  end

endmodule
