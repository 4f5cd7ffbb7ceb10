// Correlation and LMS pass requests of the solver, and the write of sums into the working store.
module hdp_solve_pass
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
#(
    parameter int unsigned NUM_COEFS = 15
) (
    input logic clk,
    input logic rst_n,

    input  logic                 start,       // pulse
    input  logic                 cancel,      // stop at once
    output logic                 pending,     // an accepted pass has not returned its done
    input  logic                 with_ep,
    input  logic                 ep_only,
    input  logic                 basis_on_x,
    input  logic [CAP_LEN_W-1:0] len,
    output logic                 finished,    // pulse

    // LMS blocks, one pass each
    input  logic                 lms_start,  // pulse
    input  logic [CAP_LEN_W-1:0] lms_first,
    input  logic [CAP_LEN_W-1:0] lms_count,
    output logic                 lms_busy,   // a block is being requested or streamed

    hdp_pass_if.master pass,

    output logic                        ws_we,
    output logic        [WS_ADDR_W-1:0] ws_addr,
    output hdp_cfloat_t                 ws_data
);

  typedef enum logic [1:0] {
    EN_R,
    EN_P,
    EN_EP,
    EN_END
  } entry_e;

  typedef enum logic [2:0] {
    PS_IDLE,
    PS_FILL,
    PS_REQUEST,
    PS_WAIT,
    PS_WRITE,
    PS_LMS_REQUEST
  } state_e;

  // Same layout as the lane type of the pass interface, which cannot be named from here.
  typedef struct packed {
    logic [1:0] op;
    logic [COEF_INDEX_W-1:0] a;
    logic [COEF_INDEX_W-1:0] b;
  } lane_t;

  localparam logic [1:0] LANE_R = 2'd1;
  localparam logic [1:0] LANE_P = 2'd2;
  localparam logic [1:0] LANE_EP = 2'd3;
  localparam int unsigned LANE_W = $clog2(CORR_LANES);
  localparam logic [COEF_INDEX_W-1:0] LAST = COEF_INDEX_W'(NUM_COEFS - 1);

  state_e state;
  entry_e entry;
  logic [COEF_INDEX_W-1:0] index_a;
  logic [COEF_INDEX_W-1:0] index_b;
  logic [LANE_W-1:0] lane;
  logic [LANE_W:0] write_lane;
  logic ep_second;  // second word of the EP lane
  logic in_flight;  // accepted by the correlator, done not yet seen
  lane_t [CORR_LANES-1:0] lanes;
  hdp_cfloat_t [CORR_LANES-1:0] results;
  logic run_basis_on_x;
  logic run_with_ep;
  logic [CAP_LEN_W-1:0] run_first;
  logic [CAP_LEN_W-1:0] run_count;

  // ENTRY SEQUENCE
  entry_e next_entry;
  logic [COEF_INDEX_W-1:0] next_a;
  logic [COEF_INDEX_W-1:0] next_b;

  always_comb begin
    next_entry = entry;
    next_a = index_a;
    next_b = index_b;
    unique case (entry)
      EN_R: begin
        if (index_b != LAST) begin
          next_b = index_b + 1'b1;
        end else if (index_a != LAST) begin
          next_a = index_a + 1'b1;
          next_b = index_a + 1'b1;
        end else begin
          next_entry = EN_P;
          next_a = '0;
          next_b = '0;
        end
      end
      EN_P: begin
        if (index_a != LAST) next_a = index_a + 1'b1;
        else next_entry = run_with_ep ? EN_EP : EN_END;
      end
      default: next_entry = EN_END;
    endcase
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= PS_IDLE;
      in_flight <= 1'b0;
      finished <= 1'b0;
    end else begin
      finished <= 1'b0;

      // A pass accepted in the cycle of a cancel is tracked as well, so the solver can wait for it.
      if (pass.req && pass.ready) in_flight <= 1'b1;
      else if (pass.done) in_flight <= 1'b0;

      if (cancel) begin
        state <= PS_IDLE;
      end else begin
        unique case (state)
          PS_IDLE: begin
            if (start) state <= PS_FILL;
            else if (lms_start) state <= PS_LMS_REQUEST;
          end
          PS_FILL: if ((32'(lane) == CORR_LANES - 1) || (next_entry == EN_END)) state <= PS_REQUEST;
          PS_REQUEST: if (pass.req && pass.ready) state <= PS_WAIT;
          PS_LMS_REQUEST: if (pass.req && pass.ready) state <= PS_IDLE;
          PS_WAIT: if (pass.done) state <= PS_WRITE;
          PS_WRITE: begin
            if (32'(write_lane) == CORR_LANES - 1 && !(lanes[write_lane[LANE_W-1:0]].op ==
                                                        LANE_EP && !ep_second)) begin
              if (entry == EN_END) begin
                state <= PS_IDLE;
                finished <= 1'b1;
              end else begin
                state <= PS_FILL;
              end
            end
          end
          default: state <= PS_IDLE;
        endcase
      end
    end
  end

  // LANE FILL AND RESULTS
  always_ff @(posedge clk) begin
    unique case (state)
      PS_IDLE: begin
        entry <= ep_only ? EN_EP : EN_R;
        index_a <= '0;
        index_b <= '0;
        run_basis_on_x <= basis_on_x;
        run_with_ep <= with_ep;
        run_first <= lms_first;
        run_count <= lms_count;
        lane <= '0;
        lanes <= '0;
      end
      PS_FILL: begin
        unique case (entry)
          EN_R: lanes[lane] <= '{op: LANE_R, a: index_a, b: index_b};
          EN_P: lanes[lane] <= '{op: LANE_P, a: index_a, b: '0};
          EN_EP: lanes[lane] <= '{op: LANE_EP, a: '0, b: '0};
          default: lanes[lane] <= '0;
        endcase
        entry <= next_entry;
        index_a <= next_a;
        index_b <= next_b;
        lane <= lane + 1'b1;
      end
      PS_WAIT: begin
        results <= pass.result;
        write_lane <= '0;
        ep_second <= 1'b0;
      end
      PS_WRITE: begin
        if (lanes[write_lane[LANE_W-1:0]].op == LANE_EP && !ep_second) begin
          ep_second <= 1'b1;
        end else begin
          ep_second <= 1'b0;
          write_lane <= write_lane + 1'b1;
          lanes[write_lane[LANE_W-1:0]] <= '0;
        end
        if (32'(write_lane) == CORR_LANES - 1) lane <= '0;
      end
      default: ;
    endcase
  end

  // PASS REQUEST
  assign pass.req = (state inside {PS_REQUEST, PS_LMS_REQUEST}) && !in_flight;
  assign pending = in_flight;
  assign lms_busy = (state == PS_LMS_REQUEST) || in_flight;
  assign pass.basis_on_x = run_basis_on_x;
  assign pass.lms = state == PS_LMS_REQUEST;
  assign pass.first = (state == PS_LMS_REQUEST) ? run_first : '0;
  assign pass.count = (state == PS_LMS_REQUEST) ? run_count : len;
  assign pass.lane = lanes;

  // WORKING STORE WRITE
  lane_t write_entry;
  hdp_cfloat_t write_result;

  always_comb begin
    write_entry = lanes[write_lane[LANE_W-1:0]];
    write_result = results[write_lane[LANE_W-1:0]];
    ws_we = 1'b0;
    ws_addr = '0;
    ws_data = write_result;
    if (state == PS_WRITE) begin
      unique case (write_entry.op)
        LANE_R: begin
          ws_we   = 1'b1;
          ws_addr = {write_entry.b[WS_ROW_W-1:0], write_entry.a[WS_COL_W-1:0]};
          ws_data = '{im: write_result.im ^ 32'h8000_0000, re: write_result.re};
        end
        LANE_P: begin
          ws_we   = 1'b1;
          ws_addr = {ROW_P, write_entry.a[WS_COL_W-1:0]};
        end
        LANE_EP: begin
          ws_we   = 1'b1;
          ws_addr = ep_second ? ADDR_EP_DEN : ADDR_EP_NUM;
          ws_data = '{im: FLOAT_ZERO, re: ep_second ? write_result.im : write_result.re};
        end
        default: ;
      endcase
    end
  end

endmodule
