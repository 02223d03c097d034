`include "hdfe_defs.vh"

module hdfe_axi_window_decode #(
    parameter NUM_ANT = 4,
    parameter NUM_LUT    = 12,
    parameter MAT_TARGET = 0
) (
    input  wire [  `HDFE_AXI_ADDR_W-5:0] word_addr,
    output wire [2*NUM_ANT+MAT_TARGET:0] target,
    output wire [  `HDFE_TGT_ADDR_W-1:0] target_addr,
    output wire                          hole
);

  localparam ADDR_W = `HDFE_AXI_ADDR_W;
  localparam TGT_ADDR_W = `HDFE_TGT_ADDR_W;
  localparam [ADDR_W-1:0] CAP_END = `HDFE_WIN_CAP_BASE + `HDFE_WIN_CAP_SIZE;

  // region field positions
  localparam CAP_LSB = 4;
  localparam CAP_MSB = $clog2(`HDFE_WIN_CAP_SIZE) - 1;
  localparam PULSE_ANT_LSB = $clog2(`HDFE_WIN_PULSE_ANT);
  localparam LUT_ANT_LSB = $clog2(`HDFE_WIN_LUT_ANT);
  localparam LUT_BANK_LSB = $clog2(`HDFE_WIN_LUT_BANK);
  localparam LUT_TABLE_LSB = $clog2(`HDFE_WIN_LUT_TABLE);
  localparam LUT_TABLE_W = LUT_BANK_LSB - LUT_TABLE_LSB;
  localparam [ADDR_W-1:0] PULSE_BASE = `HDFE_WIN_PULSE_BASE;
  localparam [ADDR_W-1:0] LUT_BASE = `HDFE_WIN_LUT_BASE;
  localparam [ADDR_W-PULSE_ANT_LSB-1:0] PULSE_PAGE = PULSE_BASE[ADDR_W-1:PULSE_ANT_LSB];
  localparam [ADDR_W-LUT_ANT_LSB-1:0] LUT_PAGE = LUT_BASE[ADDR_W-1:LUT_ANT_LSB];
  localparam [LUT_TABLE_W:0] LUT_COUNT = NUM_LUT[LUT_TABLE_W:0];
  localparam [ADDR_W-1:0] MAT_BASE = `HDFE_WIN_MAT_BASE;
  localparam [ADDR_W-1:0] MAT_END = `HDFE_WIN_MAT_BASE + `HDFE_WIN_ENG_SIZE;
  localparam MAT_MSB = $clog2(`HDFE_WIN_ENG_SIZE) - 1;

  wire [ADDR_W-1:0] byte_addr = {word_addr, 4'b0000};
  wire [ADDR_W-PULSE_ANT_LSB-1:0] pulse_page = byte_addr[ADDR_W-1:PULSE_ANT_LSB];
  wire [ADDR_W-LUT_ANT_LSB-1:0] lut_page = byte_addr[ADDR_W-1:LUT_ANT_LSB];
  wire [LUT_TABLE_W-1:0] lut_table = byte_addr[LUT_BANK_LSB-1:LUT_TABLE_LSB];
  wire lut_table_ok = {1'b0, lut_table} < LUT_COUNT;

  // target select
  wire [NUM_ANT-1:0] pulse_hit;
  wire [NUM_ANT-1:0] lut_hit;
  // the capture buffer starts at zero, only its upper bound is compared
  wire cap_hit = byte_addr < CAP_END;

  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_ant
      assign pulse_hit[ant] = pulse_page == PULSE_PAGE + ant;
      assign lut_hit[ant]   = lut_page == LUT_PAGE + ant && lut_table_ok;
    end
  endgenerate

  // word index inside the target
  wire [TGT_ADDR_W-1:0] cap_word = byte_addr[CAP_MSB:CAP_LSB];
  wire [TGT_ADDR_W-1:0] pulse_word = {
    {(TGT_ADDR_W - PULSE_ANT_LSB + 4) {1'b0}}, byte_addr[PULSE_ANT_LSB-1:4]
  };
  wire [TGT_ADDR_W-1:0] lut_word = {
    {(TGT_ADDR_W - LUT_ANT_LSB + 4) {1'b0}}, byte_addr[LUT_ANT_LSB-1:4]
  };

  // matrix and coefficient memory, present only with the adaptation engine
  wire mat_hit = (byte_addr >= MAT_BASE) & (byte_addr < MAT_END);
  wire [TGT_ADDR_W-1:0] mat_word = {{(TGT_ADDR_W - MAT_MSB + 3) {1'b0}}, byte_addr[MAT_MSB:4]};
  wire [TGT_ADDR_W-1:0] lut_or_mat_word;

  generate
    if (MAT_TARGET != 0) begin : g_mat
      assign target = {mat_hit, lut_hit, pulse_hit, cap_hit};
      assign lut_or_mat_word = mat_hit ? mat_word : lut_word;
    end else begin : g_no_mat
      assign target = {lut_hit, pulse_hit, cap_hit};
      assign lut_or_mat_word = lut_word;
    end
  endgenerate

  assign hole = ~|target;
  assign target_addr = cap_hit ? cap_word : (|pulse_hit) ? pulse_word : lut_or_mat_word;

endmodule
