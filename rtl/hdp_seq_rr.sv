// Round-robin pick among requesters, starting after the last one granted.
module hdp_seq_rr #(
    parameter int unsigned N = 4,
    localparam int unsigned INDEX_W = N > 1 ? $clog2(N) : 1
) (
    input  logic [      N-1:0] req,
    /* verilator lint_off UNUSEDSIGNAL */  // a single requester has no order
    input  logic [INDEX_W-1:0] last,   // index granted most recently
    /* verilator lint_on UNUSEDSIGNAL */
    output logic               valid,
    output logic [INDEX_W-1:0] index
);

  logic [N-1:0] after_last;
  logic found_after;
  logic [INDEX_W-1:0] index_after;
  logic [INDEX_W-1:0] index_any;

  // REQUESTERS ABOVE THE LAST GRANT
  assign after_last[0] = 1'b0;
  for (genvar i = 1; i < N; i++) begin : g_mask
    assign after_last[i] = req[i] && (INDEX_W'(i) > last);
  end

  // LOWEST INDEX OF EACH SET
  always_comb begin
    found_after = 1'b0;
    index_after = '0;
    index_any   = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (after_last[i]) begin
        found_after = 1'b1;
        index_after = INDEX_W'(i);
      end
      if (req[i]) index_any = INDEX_W'(i);
    end
  end

  assign valid = |req;
  assign index = found_after ? index_after : index_any;

endmodule
