// Logs every operation of every hdp_fma as hex a b c y when +fma_log=FILE is given.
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

  int log_file;
  string log_name;
  logic [3*FP_W-1:0] operands[$];

  initial begin
    log_file = 0;
    if ($value$plusargs("fma_log=%s", log_name)) log_file = $fopen(log_name, "a");
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      operands.delete();
    end else begin
      if (out_valid && operands.size() > 0) begin
        if (log_file != 0) begin
          $fdisplay(log_file, "%h %h %h %h", operands[0][3*FP_W-1-:FP_W],
                    operands[0][2*FP_W-1-:FP_W], operands[0][FP_W-1:0], y);
          $fflush(log_file);
        end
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
