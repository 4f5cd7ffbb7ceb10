// Result write-back of the solver: seeds, EP register and the working-store write select.
module hdp_solve_writeback
  import hdp_pkg::*;
  import hdp_solve_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        fma_in_write,   // with the operands entering the FMA
    input logic        [WS_ADDR_W-1:0] fma_in_addr_d,
    input writeback_e                  fma_in_wb,
    input logic                        fma_out_valid,
    input hdp_cfloat_t                 fma_y,

    output logic [ 6:0] rsqrt_index,
    output logic [ 5:0] recip_index,
    input  logic [22:0] rsqrt_frac,
    input  logic [22:0] recip_frac,

    input  logic            issue,             // any operation entering the operand register
    output logic            outstanding_zero,
    input  logic            flag_den_ok,
    output logic [FP_W-1:0] ep_value,

    input logic                        pass_we,
    input logic        [WS_ADDR_W-1:0] pass_addr,
    input hdp_cfloat_t                 pass_data,
    input logic                        load_pending,
    input logic                        load_lut,
    input logic        [   NODE_W-1:0] load_index,
    input hdp_cfloat_t                 store_rd_data,
    input logic                        store_rd_identity,

    output logic                        ws_we,
    output logic        [WS_ADDR_W-1:0] ws_wr_addr,
    output hdp_cfloat_t                 ws_wr_data
);

  localparam int unsigned OUTSTANDING_W = 5;

  // RESULT PIPELINE
  logic [LAT_CFMA-1:0][WS_ADDR_W-1:0] wb_addr_pipe;
  logic [LAT_CFMA-1:0] wb_write_pipe;
  logic [LAT_CFMA-1:0][1:0] wb_mode_pipe;

  always_ff @(posedge clk) begin
    wb_addr_pipe  <= {wb_addr_pipe[LAT_CFMA-2:0], fma_in_addr_d};
    wb_write_pipe <= {wb_write_pipe[LAT_CFMA-2:0], fma_in_write};
    wb_mode_pipe  <= {wb_mode_pipe[LAT_CFMA-2:0], fma_in_wb};
  end

  // SEEDS
  writeback_e wb_mode;
  hdp_cfloat_t wb_result;
  logic signed [9:0] seed_exp;

  always_comb begin
    wb_mode = writeback_e'(wb_mode_pipe[LAT_CFMA-1]);
    rsqrt_index = {~fma_y.re[23], fma_y.re[22:17]};
    recip_index = fma_y.re[22:17];
    seed_exp = '0;
    wb_result = fma_y;
    unique case (wb_mode)
      WB_RSQRT: begin
        seed_exp  = 10'sd126 - ((10'(fma_y.re[30:23]) - 10'sd127) >>> 1);
        wb_result = '{im: FLOAT_ZERO, re: {1'b0, seed_exp[7:0], rsqrt_frac}};
      end
      WB_RECIP: begin
        seed_exp = 10'sd253 - 10'(fma_y.re[30:23]);
        if (seed_exp < 10'sd1) wb_result = '{im: FLOAT_ZERO, re: FLOAT_ZERO};
        else wb_result = '{im: FLOAT_ZERO, re: {fma_y.re[31], seed_exp[7:0], recip_frac}};
      end
      default: ;
    endcase
  end

  logic wb_write;
  logic [WS_ADDR_W-1:0] wb_addr;
  logic wb_done;  // the result is in the working store

  assign wb_write = fma_out_valid && wb_write_pipe[LAT_CFMA-1];
  assign wb_addr  = wb_addr_pipe[LAT_CFMA-1];

  always_ff @(posedge clk) begin
    if (!rst_n) wb_done <= 1'b0;
    else wb_done <= fma_out_valid;
  end

  // Ops issued and not yet written; an instruction starts only when this is zero.
  logic [OUTSTANDING_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUTSTANDING_W'(issue) - OUTSTANDING_W'(wb_done);
  end

  assign outstanding_zero = outstanding == '0;

  // EP REGISTER
  always_ff @(posedge clk) begin
    if (wb_write && (wb_addr == ADDR_EP)) ep_value <= flag_den_ok ? wb_result.re : FLOAT_ZERO;
  end

  // WORKING STORE WRITE SELECT
  always_comb begin
    ws_we = wb_write;
    ws_wr_addr = wb_addr;
    ws_wr_data = wb_result;
    if (pass_we) begin
      ws_we = 1'b1;
      ws_wr_addr = pass_addr;
      ws_wr_data = pass_data;
    end else if (load_pending) begin
      ws_we = 1'b1;
      ws_wr_addr = load_lut ? {ROW_LMS_F[WS_ROW_W-1:1], load_index} :
          {ROW_P, load_index[WS_COL_W-1:0]};
      if (!store_rd_identity) ws_wr_data = store_rd_data;
      else if (load_lut || (load_index == '0)) ws_wr_data = '{im: FLOAT_ZERO, re: FLOAT_ONE};
      else ws_wr_data = '0;
    end
  end

endmodule
