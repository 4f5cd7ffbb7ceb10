// One complex multiply-accumulate lane of the correlator.
module hdp_corr_lane
  import hdp_pkg::*;
#(
    parameter int unsigned BASIS   = 15,
    parameter int unsigned VALUE_W = 18
) (
    input logic clk,
    input logic rst_n,

    input logic [    BASIS-1:0][2*VALUE_W-1:0] psi,
    input logic [2*VALUE_W-1:0]                in_x,
    input logic [2*VALUE_W-1:0]                in_r,
    input logic [2*VALUE_W-1:0]                in_y,
    input logic                                in_valid,
    input logic                                in_accumulate,
    input logic                                in_first,
    input logic                                in_last,
    input logic                                in_slot,
    input logic                                in_drop,        // left out of LANE_EP sums

    // operation of each pass slot
    input logic [1:0][             1:0] slot_op,  // hdp_pass_if lane_op_e encoding
    input logic [1:0][COEF_INDEX_W-1:0] slot_a,
    input logic [1:0][COEF_INDEX_W-1:0] slot_b,

    output logic                    sum_valid,    // pulse, sums of the pass just finished
    output logic signed [ACC_W-1:0] sum_re,
    output logic signed [ACC_W-1:0] sum_im,
    output logic        [      1:0] sum_shift_re
);

  localparam logic [1:0] OP_OFF = 2'd0;
  localparam logic [1:0] OP_R = 2'd1;
  localparam logic [1:0] OP_P = 2'd2;
  localparam logic [1:0] OP_EP = 2'd3;
  localparam int unsigned OPERAND_W = VALUE_W + 1;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned EP_SHIFT = 2;
  localparam int unsigned SLOTS = 1 << COEF_INDEX_W;
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  typedef struct packed {
    logic signed [VALUE_W-1:0] q;
    logic signed [VALUE_W-1:0] i;
  } cvalue_t;

  typedef logic signed [OPERAND_W-1:0] operand_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // The accumulate is a carry-select add, both upper halves formed while the lower half settles its
  // carry, because one 48-bit carry chain missed the clock in the four-channel build.
  function automatic logic signed [ACC_W-1:0] add_select(input logic signed [ACC_W-1:0] a,
                                                         input logic signed [ACC_W-1:0] b);
    logic [LOW_W:0] low;
    logic [HIGH_W-1:0] high_plain;
    logic [HIGH_W-1:0] high_carry;
    low = {1'b0, a[LOW_W-1:0]} + {1'b0, b[LOW_W-1:0]};
    high_plain = a[ACC_W-1:LOW_W] + b[ACC_W-1:LOW_W];
    high_carry = a[ACC_W-1:LOW_W] + b[ACC_W-1:LOW_W] + 1'b1;
    return {low[LOW_W] ? high_carry : high_plain, low[LOW_W-1:0]};
  endfunction

  logic [SLOTS-1:0][2*VALUE_W-1:0] psi_slots;  // zero above the last basis function
  logic [1:0] op;
  cvalue_t a_value;
  cvalue_t b_value;
  cvalue_t x_value;
  cvalue_t y_value;
  operand_t error_i;
  operand_t error_q;

  operand_t left_q[4];
  operand_t right_q[4];
  product_t product_q[4];
  logic [1:0] op_q[3];
  logic [2:0] accumulate_q;
  logic [2:0] first_q;
  logic [2:0] last_q;

  logic signed [ACC_W-1:0] term_re_q;
  logic signed [ACC_W-1:0] term_im_q;
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] next_re;
  logic signed [ACC_W-1:0] next_im;

  // OPERAND SELECT
  always_comb begin
    psi_slots = '0;
    psi_slots[BASIS-1:0] = psi;
  end

  assign op = slot_op[in_slot];
  assign a_value = cvalue_t'(psi_slots[slot_a[in_slot]]);
  assign b_value = (op == OP_P) ? cvalue_t'(in_r) : cvalue_t'(psi_slots[slot_b[in_slot]]);
  assign x_value = cvalue_t'(in_x);
  assign y_value = cvalue_t'(in_y);
  assign error_i = operand_t'(x_value.i) - operand_t'(y_value.i);
  assign error_q = operand_t'(x_value.q) - operand_t'(y_value.q);

  always_ff @(posedge clk) begin
    case (op)
      OP_R, OP_P: begin
        left_q[0]  <= operand_t'(a_value.i);
        right_q[0] <= operand_t'(b_value.i);
        left_q[1]  <= operand_t'(a_value.q);
        right_q[1] <= operand_t'(b_value.q);
        left_q[2]  <= operand_t'(a_value.i);
        right_q[2] <= operand_t'(b_value.q);
        left_q[3]  <= operand_t'(a_value.q);
        right_q[3] <= operand_t'(b_value.i);
      end
      OP_EP: begin
        if (in_drop) begin
          for (int p = 0; p < 4; p++) begin
            left_q[p]  <= '0;
            right_q[p] <= '0;
          end
        end else begin
          left_q[0]  <= error_i;
          right_q[0] <= error_i;
          left_q[1]  <= error_q;
          right_q[1] <= error_q;
          left_q[2]  <= operand_t'(x_value.i);
          right_q[2] <= operand_t'(x_value.i);
          left_q[3]  <= operand_t'(x_value.q);
          right_q[3] <= operand_t'(x_value.q);
        end
      end
      default: begin
        for (int p = 0; p < 4; p++) begin
          left_q[p]  <= '0;
          right_q[p] <= '0;
        end
      end
    endcase
  end

  // PRODUCTS
  always_ff @(posedge clk) begin
    for (int p = 0; p < 4; p++) product_q[p] <= left_q[p] * right_q[p];
  end

  // TERMS
  always_ff @(posedge clk) begin
    if (op_q[1] == OP_EP) begin
      term_re_q <= (ACC_W'(product_q[0]) + ACC_W'(product_q[1])) >>> EP_SHIFT;
      term_im_q <= ACC_W'(product_q[2]) + ACC_W'(product_q[3]);
    end else begin
      term_re_q <= ACC_W'(product_q[0]) + ACC_W'(product_q[1]);
      term_im_q <= ACC_W'(product_q[2]) - ACC_W'(product_q[3]);
    end
  end

  // FLAGS
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accumulate_q <= '0;
      first_q <= '0;
      last_q <= '0;
      for (int s = 0; s < 3; s++) op_q[s] <= OP_OFF;
    end else begin
      accumulate_q <= {accumulate_q[1:0], in_valid && in_accumulate};
      first_q <= {first_q[1:0], in_first};
      last_q <= {last_q[1:0], in_valid && in_last};
      op_q[0] <= op;
      op_q[1] <= op_q[0];
      op_q[2] <= op_q[1];
    end
  end

  // ACCUMULATE
  assign next_re = first_q[2] ? term_re_q : add_select(acc_re_q, term_re_q);
  assign next_im = first_q[2] ? term_im_q : add_select(acc_im_q, term_im_q);

  always_ff @(posedge clk) begin
    if (accumulate_q[2]) begin
      acc_re_q <= next_re;
      acc_im_q <= next_im;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) sum_valid <= 1'b0;
    else sum_valid <= last_q[2];
  end

  always_ff @(posedge clk) begin
    if (last_q[2]) begin
      sum_re <= accumulate_q[2] ? next_re : '0;
      sum_im <= accumulate_q[2] ? next_im : '0;
      sum_shift_re <= (op_q[2] == OP_EP) ? 2'(EP_SHIFT) : 2'd0;
    end
  end

endmodule
