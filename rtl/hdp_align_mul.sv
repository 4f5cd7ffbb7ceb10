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
  localparam int unsigned COUNT_W = $clog2(CHUNKS + 1);
  localparam int unsigned INDEX_W = $clog2(CHUNKS);

  logic busy_q;
  logic [WIDTH-1:0] a_q;
  logic [WIDTH-1:0] b_q;
  logic [INDEX_W-1:0] a_index_q;
  logic [INDEX_W-1:0] b_index_q;
  logic [INDEX_W-1:0] a_last_q;  // index of the highest non-zero chunk
  logic [INDEX_W-1:0] b_last_q;
  logic [2*CHUNK_W-1:0] partial;
  logic [2*CHUNK_W-1:0] first_partial;
  logic [COUNT_W-1:0] a_chunks;
  logic [COUNT_W-1:0] b_chunks;
  logic single;

  // Only the chunks up to the highest non-zero one are visited.
  function automatic logic [COUNT_W-1:0] chunks_used(input logic [WIDTH-1:0] value);
    chunks_used = COUNT_W'(1);
    for (int c = 1; c < CHUNKS; c++) begin
      if (value[c*CHUNK_W+:CHUNK_W] != '0) chunks_used = COUNT_W'(c + 1);
    end
  endfunction

  assign partial = a_q[a_index_q*CHUNK_W+:CHUNK_W] * b_q[b_index_q*CHUNK_W+:CHUNK_W];

  // The lowest partial product is taken straight from the operands in the start cycle.
  assign first_partial = a[CHUNK_W-1:0] * b[CHUNK_W-1:0];
  assign a_chunks = chunks_used(a);
  assign b_chunks = chunks_used(b);
  assign single = (a_chunks == COUNT_W'(1)) && (b_chunks == COUNT_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_q <= !single;
        done   <= single;
      end else if (busy_q && a_index_q == a_last_q && b_index_q == b_last_q) begin
        busy_q <= 1'b0;
        done   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      a_q <= a;
      b_q <= b;
      a_last_q <= INDEX_W'(a_chunks - 1'b1);
      b_last_q <= INDEX_W'(b_chunks - 1'b1);
      a_index_q <= (a_chunks == COUNT_W'(1)) ? INDEX_W'(0) : INDEX_W'(1);
      b_index_q <= (a_chunks == COUNT_W'(1)) ? INDEX_W'(1) : INDEX_W'(0);
      product <= (2 * WIDTH)'(first_partial);
    end else if (busy_q) begin
      product <= product + ((2 * WIDTH)'(partial) << ((32'(a_index_q) + 32'(b_index_q)) * CHUNK_W));
      if (a_index_q == a_last_q) begin
        a_index_q <= '0;
        b_index_q <= b_index_q + 1'b1;
      end else begin
        a_index_q <= a_index_q + 1'b1;
      end
    end
  end

endmodule
