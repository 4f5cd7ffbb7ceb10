// Iterative unsigned multiplier, one 16 x 16 partial product per cycle.
module hdp_align_mul #(
    parameter int unsigned WIDTH = 64  // multiple of CHUNK_W
) (
    input logic clk,
    input logic rst_n,

    input  logic               start,
    input  logic [  WIDTH-1:0] a,
    input  logic [  WIDTH-1:0] b,
    output logic               done,    // pulse, product valid
    output logic [2*WIDTH-1:0] product
);

  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = WIDTH / CHUNK_W;
  localparam int unsigned INDEX_W = $clog2(CHUNKS + 1);

  logic busy_q;
  logic [WIDTH-1:0] a_q;
  logic [WIDTH-1:0] b_q;
  logic [INDEX_W-1:0] a_index_q;
  logic [INDEX_W-1:0] b_index_q;
  logic [INDEX_W-1:0] a_chunks_q;
  logic [INDEX_W-1:0] b_chunks_q;
  logic [2*CHUNK_W-1:0] partial;

  // Only the chunks up to the highest non-zero one are visited.
  function automatic logic [INDEX_W-1:0] chunks_used(input logic [WIDTH-1:0] value);
    chunks_used = INDEX_W'(1);
    for (int c = 1; c < CHUNKS; c++) begin
      if (value[c*CHUNK_W+:CHUNK_W] != '0) chunks_used = INDEX_W'(c + 1);
    end
  endfunction

  assign partial = a_q[a_index_q*CHUNK_W+:CHUNK_W] * b_q[b_index_q*CHUNK_W+:CHUNK_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= 1'b1;
      end else if (busy_q && a_index_q == a_chunks_q - 1'b1 && b_index_q == b_chunks_q - 1'b1) begin
        busy_q <= 1'b0;
        done   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q <= a;
      b_q <= b;
      a_chunks_q <= chunks_used(a);
      b_chunks_q <= chunks_used(b);
      a_index_q <= '0;
      b_index_q <= '0;
      product <= '0;
    end else if (busy_q) begin
      product <= product + ((2 * WIDTH)'(partial) << ((32'(a_index_q) + 32'(b_index_q)) * CHUNK_W));
      if (a_index_q == a_chunks_q - 1'b1) begin
        a_index_q <= '0;
        b_index_q <= b_index_q + 1'b1;
      end else begin
        a_index_q <= a_index_q + 1'b1;
      end
    end
  end

endmodule
