// Presents every finished operation of one hdp_fma with its operands, for the bench to check.
module hdp_fma_monitor
  import hdp_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            in_valid,
    input logic [FP_W-1:0] a,
    input logic [FP_W-1:0] b,
    input logic [FP_W-1:0] c,
    input logic            out_valid,
    input logic [FP_W-1:0] y
);

  logic [3*FP_W-1:0] operands[$];
  logic logged;  // the next four hold one operation
  logic [FP_W-1:0] logged_a;
  logic [FP_W-1:0] logged_b;
  logic [FP_W-1:0] logged_c;
  logic [FP_W-1:0] logged_y;

  always @(posedge clk) begin
    logged <= 1'b0;
    if (!rst_n) begin
      operands.delete();
    end else begin
      if (out_valid && operands.size() > 0) begin
        logged <= 1'b1;
        {logged_a, logged_b, logged_c} <= operands[0];
        logged_y <= y;
        void'(operands.pop_front());
      end
      if (in_valid) operands.push_back({a, b, c});
    end
  end

endmodule

bind hdp_fma hdp_fma_monitor u_fma_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(in_valid),
    .a(a),
    .b(b),
    .c(c),
    .out_valid(out_valid),
    .y(y)
);
