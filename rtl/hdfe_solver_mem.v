`include "hdfe_defs.vh"

module hdfe_solver_mem #(
    parameter DEPTH  = 860,
    parameter ADDR_W = 10
) (
    input  wire                         clk,
    input  wire                         rd_en,
    input  wire [           ADDR_W-1:0] rd_addr,
    output wire [`HDFE_MAT_ENTRY_W-1:0] rd_data,
    input  wire                         wr_en,
    input  wire [           ADDR_W-1:0] wr_addr,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] wr_data
);

  localparam BANK_W = 7;
  localparam BANK_DEPTH = 1 << BANK_W;
  localparam BANKS = (DEPTH + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam SEL_W = ADDR_W - BANK_W;

  wire [`HDFE_MAT_ENTRY_W-1:0] bank_data  [0:BANKS-1];
  reg  [            SEL_W-1:0] rd_sel_reg;

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      hdfe_ram_1r1w #(
          .WIDTH (`HDFE_MAT_ENTRY_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (rd_en && rd_addr[ADDR_W-1:BANK_W] == bank),
          .rd_addr(rd_addr[BANK_W-1:0]),
          .rd_data(bank_data[bank]),
          .wr_en  (wr_en && wr_addr[ADDR_W-1:BANK_W] == bank),
          .wr_addr(wr_addr[BANK_W-1:0]),
          .wr_data(wr_data)
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rd_en) begin
      rd_sel_reg <= rd_addr[ADDR_W-1:BANK_W];
    end
  end

  assign rd_data = bank_data[rd_sel_reg];

endmodule
