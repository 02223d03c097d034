`include "hdfe_defs.vh"

module hdfe_adapt_mat #(
    parameter integer NUM_COEF = 40
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         we,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] waddr,
    input  wire [`HDFE_MAT_ENTRY_W-1:0] wdata,
    input  wire                         re,
    input  wire [ `HDFE_MAT_ADDR_W-1:0] raddr,
    output wire [`HDFE_MAT_ENTRY_W-1:0] rdata
);

  localparam integer WORD_W = `HDFE_MAT_ENTRY_W;
  localparam integer BANKS = 8;
  localparam integer BANK_ADDR_W = 7;
  localparam integer COEF_ADDR_W = 6;
  localparam integer REGION_BIT = `HDFE_MAT_ADDR_W - 1;
  localparam [COEF_ADDR_W:0] COEF_COUNT = NUM_COEF[COEF_ADDR_W:0];
  localparam [COEF_ADDR_W-1:0] COEF_FIRST = {COEF_ADDR_W{1'b0}};
  localparam integer LAST_N = NUM_COEF - 1;
  localparam integer STATUS_N = `HDFE_COEF_STATUS;
  localparam [COEF_ADDR_W-1:0] COEF_LAST = LAST_N[COEF_ADDR_W-1:0];
  localparam [COEF_ADDR_W-1:0] STATUS_INDEX = STATUS_N[COEF_ADDR_W-1:0];
  localparam SEQ_W = `HDFE_COEF_SEQ_W;
  localparam VALID_BIT = `HDFE_COEF_VALID_BIT;

  wire [BANKS*WORD_W-1:0] bank_rdata;
  wire [WORD_W-1:0] coef_rdata;

  wire w_coef = waddr[REGION_BIT];
  wire r_coef = raddr[REGION_BIT];
  wire [2:0] w_bank = waddr[BANK_ADDR_W+:3];
  wire [2:0] r_bank = raddr[BANK_ADDR_W+:3];

  // matrix region
  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      hdfe_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (1 << BANK_ADDR_W),
          .ADDR_W(BANK_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .rd_en  (re && !r_coef && (r_bank == bank)),
          .rd_addr(raddr[BANK_ADDR_W-1:0]),
          .rd_data(bank_rdata[bank*WORD_W+:WORD_W]),
          .wr_en  (we && !w_coef && (w_bank == bank)),
          .wr_addr(waddr[BANK_ADDR_W-1:0]),
          .wr_data(wdata)
      );
    end
  endgenerate

  // coefficient region
  hdfe_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (1 << COEF_ADDR_W),
      .ADDR_W(COEF_ADDR_W)
  ) u_coef (
      .clk    (clk),
      .rd_en  (re && r_coef),
      .rd_addr(raddr[COEF_ADDR_W-1:0]),
      .rd_data(coef_rdata),
      .wr_en  (we && w_coef),
      .wr_addr(waddr[COEF_ADDR_W-1:0]),
      .wr_data(wdata)
  );

  // coefficient status word
  wire             coef_first_we = we && w_coef && (waddr[COEF_ADDR_W-1:0] == COEF_FIRST);
  wire             coef_last_we = we && w_coef && (waddr[COEF_ADDR_W-1:0] == COEF_LAST);
  reg  [SEQ_W-1:0] seq_reg;
  reg              valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seq_reg   <= {SEQ_W{1'b0}};
      valid_reg <= 1'b0;
    end else begin
      if (coef_first_we) begin
        seq_reg <= seq_reg + 1'b1;
      end
      if (coef_last_we) begin
        valid_reg <= 1'b1;
      end else if (coef_first_we) begin
        valid_reg <= 1'b0;
      end
    end
  end

  wire [WORD_W-1:0] status_word = {{(WORD_W - VALID_BIT - 1) {1'b0}}, valid_reg, seq_reg};

  // read select, held with the data
  reg sel_coef_reg;
  reg sel_blank_reg;
  reg sel_status_reg;
  reg [2:0] sel_bank_reg;
  reg [WORD_W-1:0] status_hold_reg;

  // the select only steers read data, so it needs no reset
  always @(posedge clk) begin
    if (re) begin
      sel_coef_reg    <= r_coef;
      sel_blank_reg   <= r_coef && ({1'b0, raddr[COEF_ADDR_W-1:0]} >= COEF_COUNT);
      sel_status_reg  <= r_coef && (raddr[COEF_ADDR_W-1:0] == STATUS_INDEX);
      sel_bank_reg    <= r_bank;
      status_hold_reg <= status_word;
    end
  end

  assign rdata = sel_status_reg ? status_hold_reg :
      sel_blank_reg ? {WORD_W{1'b0}} :
      sel_coef_reg ? coef_rdata : bank_rdata[sel_bank_reg*WORD_W+:WORD_W];

endmodule
