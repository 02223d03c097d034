`include "hdfe_defs.vh"

module hdfe_align_window #(
    parameter integer TAPS = 5
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         abort,
    input  wire                         load,
    input  wire [                 13:0] load_sample,
    input  wire                         adv,
    input  wire                         step2,
    output wire                         ready,
    output wire                         rd_req,
    output wire [   `HDFE_CAP_RD_W-1:0] rd_addr,
    input  wire [`HDFE_CAP_MACRO_W-1:0] rd_data,
    output wire [TAPS*`HDFE_CPLX_W-1:0] taps
);

  localparam integer POS_W = 3;
  localparam integer WINDOW_W = 2 * `HDFE_CAP_MACRO_W;

  localparam [1:0] FILL_NONE = 2'd0;
  localparam [1:0] FILL_NEXT = 2'd1;
  localparam [1:0] FILL_CUR = 2'd2;

  reg  [`HDFE_CAP_MACRO_W-1:0] cur_reg;
  reg  [`HDFE_CAP_MACRO_W-1:0] next_reg;
  reg  [            POS_W-1:0] pos_reg;
  reg  [   `HDFE_CAP_RD_W-1:0] addr_reg;
  reg  [                  1:0] fill_reg;
  reg                          to_cur_reg;
  reg                          to_next_reg;
  reg                          ready_reg;

  wire [              POS_W:0] pos_step = {1'b0, pos_reg} + (step2 ? 4'd2 : 4'd1);
  wire                         wrap = adv && pos_step[POS_W];
  wire [         WINDOW_W-1:0] window = {next_reg, cur_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         WINDOW_W-1:0] shifted = window >> {pos_reg, 5'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  assign rd_req  = (fill_reg != FILL_NONE) || wrap;
  assign rd_addr = addr_reg;
  assign ready   = ready_reg;
  assign taps    = shifted[TAPS*`HDFE_CPLX_W-1:0];

  // read requests and fill
  always @(posedge clk) begin
    if (!rst_n || abort) begin
      addr_reg    <= {`HDFE_CAP_RD_W{1'b0}};
      pos_reg     <= {POS_W{1'b0}};
      fill_reg    <= FILL_NONE;
      to_cur_reg  <= 1'b0;
      to_next_reg <= 1'b0;
      ready_reg   <= 1'b0;
    end else if (load) begin
      addr_reg    <= load_sample[13:POS_W];
      pos_reg     <= load_sample[POS_W-1:0];
      fill_reg    <= FILL_CUR;
      to_cur_reg  <= 1'b0;
      to_next_reg <= 1'b0;
      ready_reg   <= 1'b0;
    end else begin
      to_cur_reg  <= (fill_reg == FILL_CUR);
      to_next_reg <= (fill_reg == FILL_NEXT) || wrap;
      if (rd_req) addr_reg <= addr_reg + 1'b1;
      if (fill_reg == FILL_CUR) fill_reg <= FILL_NEXT;
      else if (fill_reg == FILL_NEXT) fill_reg <= FILL_NONE;
      if (to_next_reg && !ready_reg) ready_reg <= 1'b1;
      if (adv) pos_reg <= pos_step[POS_W-1:0];
    end
  end

  // the word after a wrap only feeds taps beyond the fifth sample, so it
  // can arrive one cycle after the shift
  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg  <= {`HDFE_CAP_MACRO_W{1'b0}};
      next_reg <= {`HDFE_CAP_MACRO_W{1'b0}};
    end else begin
      if (to_cur_reg) cur_reg <= rd_data;
      else if (wrap) cur_reg <= next_reg;
      if (to_next_reg) next_reg <= rd_data;
    end
  end

endmodule
