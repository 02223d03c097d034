`include "hdfe_defs.vh"

module hdfe_obs_capbuf #(
    parameter integer MACROS = `HDFE_CAP_SAMPLES / 8 / `HDFE_CAP_MACRO_WORDS
) (
    input  wire                           clk,
    input  wire                           hw_rst_n,
    input  wire                           bus_block,
    input  wire                           xu_we,
    input  wire [                   10:0] xu_addr,
    input  wire [  `HDFE_CAP_MACRO_W-1:0] x_wdata,
    input  wire [  `HDFE_CAP_MACRO_W-1:0] u_wdata,
    input  wire                           y_we,
    input  wire [                   10:0] y_addr,
    input  wire [  `HDFE_CAP_MACRO_W-1:0] y_wdata,
    output wire                           write_pending,
    output wire                           bus_write,
    input  wire                           eng_rd_en,
    input  wire [   3*`HDFE_CAP_RD_W-1:0] eng_rd_addr,
    output wire [3*`HDFE_CAP_MACRO_W-1:0] eng_rd_data,
    input  wire                           s_cap_req_valid,
    output wire                           s_cap_req_ready,
    input  wire                           s_cap_req_write,
    input  wire [   `HDFE_TGT_ADDR_W-1:0] s_cap_req_addr,
    input  wire [   `HDFE_AXI_DATA_W-1:0] s_cap_req_wdata,
    input  wire [                    3:0] s_cap_req_wen,
    output wire                           s_cap_rsp_valid,
    output wire [   `HDFE_AXI_DATA_W-1:0] s_cap_rsp_rdata,
    output wire                           s_cap_rsp_err
);

  localparam SIGNALS = 3;
  localparam RAMS = SIGNALS * MACROS;
  localparam ROW_W = 8;
  localparam MACRO_W = 3;
  localparam WORD_W = `HDFE_CAP_MACRO_W;
  localparam HALF_W = `HDFE_AXI_DATA_W;
  localparam [1:0] SIG_NONE = 2'd3;

  // request decode
  wire       accept;
  wire [1:0] req_signal;
  wire       req_err;

  assign accept     = s_cap_req_valid & s_cap_req_ready;
  assign req_signal = s_cap_req_addr[13:12];
  assign req_err    = bus_block | (req_signal == SIG_NONE);

  // ram access
  reg               p1_valid_reg;
  reg               p1_write_reg;
  reg               p1_err_reg;
  reg [        1:0] p1_signal_reg;
  reg [MACRO_W-1:0] p1_macro_reg;
  reg [  ROW_W-1:0] p1_row_reg;
  reg               p1_half_reg;
  reg [ HALF_W-1:0] p1_wdata_reg;
  reg [        3:0] p1_wen_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      p1_valid_reg <= 1'b0;
      p1_write_reg <= 1'b0;
      p1_err_reg   <= 1'b0;
    end else begin
      p1_valid_reg <= accept;
      p1_write_reg <= s_cap_req_write;
      p1_err_reg   <= req_err;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      p1_signal_reg <= req_signal;
      p1_macro_reg  <= s_cap_req_addr[11:9];
      p1_row_reg    <= s_cap_req_addr[8:1];
      p1_half_reg   <= s_cap_req_addr[0];
      p1_wdata_reg  <= s_cap_req_wdata;
      p1_wen_reg    <= s_cap_req_wen;
    end
  end

  // read data back
  reg               p2_valid_reg;
  reg               p2_write_reg;
  reg               p2_err_reg;
  reg [        1:0] p2_signal_reg;
  reg [MACRO_W-1:0] p2_macro_reg;
  reg [  ROW_W-1:0] p2_row_reg;
  reg               p2_half_reg;
  reg [ HALF_W-1:0] p2_wdata_reg;
  reg [        3:0] p2_wen_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      p2_valid_reg <= 1'b0;
      p2_write_reg <= 1'b0;
      p2_err_reg   <= 1'b0;
    end else begin
      p2_valid_reg <= p1_valid_reg;
      p2_write_reg <= p1_write_reg;
      p2_err_reg   <= p1_err_reg;
    end
  end

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      p2_signal_reg <= p1_signal_reg;
      p2_macro_reg  <= p1_macro_reg;
      p2_row_reg    <= p1_row_reg;
      p2_half_reg   <= p1_half_reg;
      p2_wdata_reg  <= p1_wdata_reg;
      p2_wen_reg    <= p1_wen_reg;
    end
  end

  wire p1_access;
  wire p1_store;
  wire p2_store;

  assign p1_access = p1_valid_reg & ~p1_err_reg;
  assign p1_store = p1_access & p1_write_reg;
  assign p2_store = p2_valid_reg & p2_write_reg & ~p2_err_reg;

  // the next access must see a write, so hold off until its word is back in the ram
  assign s_cap_req_ready = ~p1_store & ~p2_store;
  assign write_pending = p1_store | p2_store;

  // word read by the bus
  wire    [WORD_W-1:0] ram_rdata[0:RAMS-1];
  reg     [WORD_W-1:0] bus_word;
  integer              bus_sig;
  integer              bus_mac;

  always @(*) begin
    bus_word = {WORD_W{1'b0}};
    for (bus_sig = 0; bus_sig < SIGNALS; bus_sig = bus_sig + 1)
    for (bus_mac = 0; bus_mac < MACROS; bus_mac = bus_mac + 1)
    if (p2_signal_reg == bus_sig[1:0] && p2_macro_reg == bus_mac[MACRO_W-1:0])
      bus_word = ram_rdata[bus_sig*MACROS+bus_mac];
  end

  // merge a half word into the old word
  wire [WORD_W-1:0] merge_mask;
  wire [HALF_W-1:0] half_mask;
  wire [WORD_W-1:0] merged_word;
  wire [HALF_W-1:0] read_half;

  assign half_mask = {
    {32{p2_wen_reg[3]}}, {32{p2_wen_reg[2]}}, {32{p2_wen_reg[1]}}, {32{p2_wen_reg[0]}}
  };
  assign merge_mask = p2_half_reg ? {half_mask, {HALF_W{1'b0}}} : {{HALF_W{1'b0}}, half_mask};
  assign merged_word = (bus_word & ~merge_mask) | ({p2_wdata_reg, p2_wdata_reg} & merge_mask);
  assign read_half = p2_half_reg ? bus_word[WORD_W-1:HALF_W] : bus_word[HALF_W-1:0];

  // write back and respond
  reg               p3_store_reg;
  reg [        1:0] p3_signal_reg;
  reg [MACRO_W-1:0] p3_macro_reg;
  reg [  ROW_W-1:0] p3_row_reg;
  reg [ WORD_W-1:0] p3_word_reg;
  reg               rsp_valid_reg;
  reg               rsp_err_reg;
  reg [ HALF_W-1:0] rsp_rdata_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      p3_store_reg  <= 1'b0;
      rsp_valid_reg <= 1'b0;
      rsp_err_reg   <= 1'b0;
    end else begin
      p3_store_reg  <= p2_store;
      rsp_valid_reg <= p2_valid_reg;
      rsp_err_reg   <= p2_err_reg;
    end
  end

  always @(posedge clk) begin
    if (p2_store) begin
      p3_signal_reg <= p2_signal_reg;
      p3_macro_reg  <= p2_macro_reg;
      p3_row_reg    <= p2_row_reg;
      p3_word_reg   <= merged_word;
    end
    if (p2_valid_reg && !p2_write_reg) rsp_rdata_reg <= p2_err_reg ? {HALF_W{1'b0}} : read_half;
  end

  assign bus_write       = p3_store_reg;
  assign s_cap_rsp_valid = rsp_valid_reg;
  assign s_cap_rsp_err   = rsp_err_reg;
  assign s_cap_rsp_rdata = rsp_rdata_reg;

  // macros, eight per signal
  genvar sig;
  genvar mac;
  generate
    for (sig = 0; sig < SIGNALS; sig = sig + 1) begin : g_signal
      wire                         capture_we;
      wire    [              10:0] capture_addr;
      wire    [        WORD_W-1:0] capture_wdata;
      wire    [`HDFE_CAP_RD_W-1:0] eng_addr = eng_rd_addr[sig*`HDFE_CAP_RD_W+:`HDFE_CAP_RD_W];
      reg     [       MACRO_W-1:0] eng_macro_reg;
      reg     [        WORD_W-1:0] eng_word;
      integer                      eng_ram;

      // engine read data, one cycle after the request
      always @(posedge clk) begin
        if (eng_rd_en) eng_macro_reg <= eng_addr[10:8];
      end

      always @(*) begin
        eng_word = {WORD_W{1'b0}};
        for (eng_ram = 0; eng_ram < MACROS; eng_ram = eng_ram + 1)
        if (eng_macro_reg == eng_ram[MACRO_W-1:0]) eng_word = ram_rdata[sig*MACROS+eng_ram];
      end

      assign eng_rd_data[sig*WORD_W+:WORD_W] = eng_word;

      if (sig == 0) begin : g_x
        assign capture_we    = xu_we;
        assign capture_addr  = xu_addr;
        assign capture_wdata = x_wdata;
      end else if (sig == 1) begin : g_u
        assign capture_we    = xu_we;
        assign capture_addr  = xu_addr;
        assign capture_wdata = u_wdata;
      end else begin : g_y
        assign capture_we    = y_we;
        assign capture_addr  = y_addr;
        assign capture_wdata = y_wdata;
      end

      for (mac = 0; mac < MACROS; mac = mac + 1) begin : g_macro
        wire              capture_hit;
        wire              bus_read_hit;
        wire              bus_write_hit;
        wire              eng_hit;
        wire              ram_en;
        wire              ram_we;
        wire [ ROW_W-1:0] ram_addr;
        wire [WORD_W-1:0] ram_wdata;

        assign capture_hit = capture_we & (capture_addr[10:8] == mac);
        assign bus_read_hit = p1_access & (p1_signal_reg == sig) & (p1_macro_reg == mac);
        assign bus_write_hit = p3_store_reg & (p3_signal_reg == sig) & (p3_macro_reg == mac);
        assign eng_hit = eng_rd_en & (eng_addr[10:8] == mac);
        assign ram_en = capture_hit | bus_read_hit | bus_write_hit | eng_hit;
        assign ram_we = capture_hit | bus_write_hit;
        assign ram_addr      = capture_hit ? capture_addr[ROW_W-1:0] :
            bus_write_hit ? p3_row_reg : bus_read_hit ? p1_row_reg : eng_addr[ROW_W-1:0];
        assign ram_wdata = capture_hit ? capture_wdata : p3_word_reg;

        hdfe_ram_sp #(
            .WIDTH (WORD_W),
            .DEPTH (`HDFE_CAP_MACRO_WORDS),
            .ADDR_W(ROW_W)
        ) u_ram (
            .clk  (clk),
            .en   (ram_en),
            .we   (ram_we),
            .addr (ram_addr),
            .wdata(ram_wdata),
            .rdata(ram_rdata[sig*MACROS+mac])
        );
      end
    end
  endgenerate

endmodule
