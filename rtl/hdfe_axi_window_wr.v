`include "hdfe_defs.vh"

module hdfe_axi_window_wr #(
    parameter NUM_ANT    = 4,
    parameter NUM_LUT    = 12,
    parameter ID_W       = 4,
    parameter MAT_TARGET = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [              ID_W-1:0] s_axi_awid,
    // low address bits unused, beats are decoded per 16-byte word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `HDFE_AXI_ADDR_W-1:0] s_axi_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   7:0] s_axi_awlen,
    input  wire [                   2:0] s_axi_awsize,
    input  wire [                   1:0] s_axi_awburst,
    input  wire                          s_axi_awvalid,
    output wire                          s_axi_awready,
    input  wire [  `HDFE_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [  `HDFE_AXI_STRB_W-1:0] s_axi_wstrb,
    // unused, the beat count comes from awlen
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                          s_axi_wlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          s_axi_wvalid,
    output wire                          s_axi_wready,
    output wire [              ID_W-1:0] s_axi_bid,
    output wire [                   1:0] s_axi_bresp,
    output wire                          s_axi_bvalid,
    input  wire                          s_axi_bready,
    output wire                          m_req_valid,
    input  wire                          m_req_ready,
    output wire [2*NUM_ANT+MAT_TARGET:0] m_req_target,
    output wire [  `HDFE_TGT_ADDR_W-1:0] m_req_addr,
    output wire [  `HDFE_AXI_DATA_W-1:0] m_req_wdata,
    output wire [                   3:0] m_req_wen,
    input  wire                          m_rsp_valid,
    input  wire                          m_rsp_err
);

  localparam NUM_TGT = 2 * NUM_ANT + 1 + MAT_TARGET;
  localparam WORD_W = `HDFE_AXI_ADDR_W - 4;
  localparam TGT_ADDR_W = `HDFE_TGT_ADDR_W;
  localparam DATA_W = `HDFE_AXI_DATA_W;
  localparam WORDS = DATA_W / 32;
  localparam LEN_W = 8;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  localparam RESP_W = 2;

  // address hold
  reg                   hold_valid_reg;
  reg                   hold_valid_next;
  reg  [      ID_W-1:0] hold_id_reg;
  reg  [      ID_W-1:0] hold_id_next;
  reg  [    WORD_W-1:0] hold_addr_reg;
  reg  [    WORD_W-1:0] hold_addr_next;
  reg  [     LEN_W-1:0] hold_len_reg;
  reg  [     LEN_W-1:0] hold_len_next;
  reg                   hold_bad_reg;
  reg                   hold_bad_next;

  // burst in progress
  reg                   burst_valid_reg;
  reg                   burst_valid_next;
  reg  [      ID_W-1:0] burst_id_reg;
  reg  [      ID_W-1:0] burst_id_next;
  reg  [    WORD_W-1:0] burst_addr_reg;
  reg  [    WORD_W-1:0] burst_addr_next;
  reg  [     LEN_W-1:0] burst_count_reg;
  reg  [     LEN_W-1:0] burst_count_next;
  reg                   burst_bad_reg;
  reg                   burst_bad_next;

  // target beat waiting for its port
  reg                   beat_valid_reg;
  reg                   beat_valid_next;
  reg  [   NUM_TGT-1:0] beat_target_reg;
  reg  [   NUM_TGT-1:0] beat_target_next;
  reg  [TGT_ADDR_W-1:0] beat_addr_reg;
  reg  [TGT_ADDR_W-1:0] beat_addr_next;
  reg  [    DATA_W-1:0] beat_wdata_reg;
  reg  [    DATA_W-1:0] beat_wdata_next;
  reg  [     WORDS-1:0] beat_wen_reg;
  reg  [     WORDS-1:0] beat_wen_next;
  reg  [   NUM_TGT-1:0] last_target_reg;
  reg  [   NUM_TGT-1:0] last_target_next;

  // response slots
  wire                  slot_room;
  wire                  fill_empty;
  wire                  head_done;
  wire [    RESP_W-1:0] head_resp;
  wire                  head_last;
  wire [      ID_W-1:0] head_id;

  // unused here, only the read engine has a data memory
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  fill_pop;
  wire [    SLOT_W-1:0] fill_slot;
  wire [    SLOT_W-1:0] head;
  /* verilator lint_on UNUSEDSIGNAL */

  // write response channel
  reg  [    RESP_W-1:0] worst_reg;
  reg  [    RESP_W-1:0] worst_next;
  reg                   bvalid_reg;
  reg                   bvalid_next;
  reg  [    RESP_W-1:0] bresp_reg;
  reg  [    RESP_W-1:0] bresp_next;
  reg  [      ID_W-1:0] bid_reg;
  reg  [      ID_W-1:0] bid_next;

  // beat decode
  wire [   NUM_TGT-1:0] decode_target;
  wire [TGT_ADDR_W-1:0] decode_addr;
  wire                  decode_hole;

  hdfe_axi_window_decode #(
      .NUM_ANT(NUM_ANT),
      .NUM_LUT   (NUM_LUT),
      .MAT_TARGET(MAT_TARGET)
  ) u_decode (
      .word_addr  (burst_addr_reg),
      .target     (decode_target),
      .target_addr(decode_addr),
      .hole       (decode_hole)
  );

  // strobe check per 32-bit word
  wire [WORDS-1:0] strobe_whole;
  wire [WORDS-1:0] strobe_part;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      assign strobe_whole[word] = &s_axi_wstrb[4*word+:4];
      assign strobe_part[word]  = |s_axi_wstrb[4*word+:4] & ~strobe_whole[word];
    end
  endgenerate

  // beat flow
  wire aw_accept = s_axi_awvalid & s_axi_awready;
  wire beat_issue = beat_valid_reg & m_req_ready;
  wire beat_room = ~beat_valid_reg | m_req_ready;
  wire addr_error = burst_bad_reg | decode_hole;
  wire beat_error = addr_error | (|strobe_part);

  // issue to a new target only after the previous one has answered every request,
  // because the slots take one response a cycle
  wire target_free = fill_empty | (decode_target == last_target_reg);

  // wready does not depend on the strobes, which only choose the response
  wire beat_open = burst_valid_reg & slot_room & beat_room & (addr_error | target_free);
  wire step = beat_open & s_axi_wvalid;
  wire burst_end = step & (burst_count_reg == 0);
  wire burst_load = hold_valid_reg & (~burst_valid_reg | burst_end);
  wire fill_push = step & ~beat_error;

  wire [RESP_W-1:0] step_resp =
      burst_bad_reg ? `HDFE_AXI_RESP_SLVERR :
      decode_hole ? `HDFE_AXI_RESP_DECERR :
      (|strobe_part) ? `HDFE_AXI_RESP_SLVERR : `HDFE_AXI_RESP_OKAY;

  // worst response, the codes order as DECERR over SLVERR over OKAY
  wire [RESP_W-1:0] merged_resp = head_resp > worst_reg ? head_resp : worst_reg;
  wire retire = head_done & (~head_last | ~bvalid_reg | s_axi_bready);
  wire retire_last = retire & head_last;

  hdfe_axi_window_slots #(
      .ID_W  (ID_W),
      .SLOTS (SLOTS),
      .SLOT_W(SLOT_W),
      .RESP_W(RESP_W)
  ) u_slots (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (step),
      .alloc_done(beat_error),
      .alloc_resp(step_resp),
      .alloc_last(burst_count_reg == 0),
      .alloc_id  (burst_id_reg),
      .rsp_valid (m_rsp_valid),
      .rsp_err   (m_rsp_err),
      .retire    (retire),
      .room      (slot_room),
      .fill_empty(fill_empty),
      .fill_pop  (fill_pop),
      .fill_slot (fill_slot),
      .head      (head),
      .head_done (head_done),
      .head_resp (head_resp),
      .head_last (head_last),
      .head_id   (head_id)
  );

  always @* begin
    hold_valid_next = hold_valid_reg;
    hold_id_next = hold_id_reg;
    hold_addr_next = hold_addr_reg;
    hold_len_next = hold_len_reg;
    hold_bad_next = hold_bad_reg;
    if (aw_accept) begin
      hold_valid_next = 1'b1;
      hold_id_next = s_axi_awid;
      hold_addr_next = s_axi_awaddr[`HDFE_AXI_ADDR_W-1:4];
      hold_len_next = s_axi_awlen;
      hold_bad_next = s_axi_awsize != `HDFE_AXI_SIZE_FULL || s_axi_awburst != `HDFE_AXI_BURST_INCR;
    end else if (burst_load) begin
      hold_valid_next = 1'b0;
    end
  end

  always @* begin
    burst_valid_next = burst_valid_reg;
    burst_id_next = burst_id_reg;
    burst_addr_next = burst_addr_reg;
    burst_count_next = burst_count_reg;
    burst_bad_next = burst_bad_reg;
    if (burst_load) begin
      burst_valid_next = 1'b1;
      burst_id_next = hold_id_reg;
      burst_addr_next = hold_addr_reg;
      burst_count_next = hold_len_reg;
      burst_bad_next = hold_bad_reg;
    end else if (burst_end) begin
      burst_valid_next = 1'b0;
    end else if (step) begin
      burst_addr_next  = burst_addr_reg + 1'b1;
      burst_count_next = burst_count_reg - 1'b1;
    end
  end

  always @* begin
    beat_valid_next = beat_valid_reg;
    beat_target_next = beat_target_reg;
    beat_addr_next = beat_addr_reg;
    beat_wdata_next = beat_wdata_reg;
    beat_wen_next = beat_wen_reg;
    last_target_next = last_target_reg;
    if (fill_push) begin
      beat_valid_next = 1'b1;
      beat_target_next = decode_target;
      beat_addr_next = decode_addr;
      beat_wdata_next = s_axi_wdata;
      beat_wen_next = strobe_whole;
      last_target_next = decode_target;
    end else if (beat_issue) begin
      beat_valid_next = 1'b0;
    end
  end

  always @* begin
    worst_next = worst_reg;
    bvalid_next = bvalid_reg;
    bresp_next = bresp_reg;
    bid_next = bid_reg;
    if (retire_last) begin
      worst_next = `HDFE_AXI_RESP_OKAY;
      bvalid_next = 1'b1;
      bresp_next = merged_resp;
      bid_next = head_id;
    end else begin
      if (retire) begin
        worst_next = merged_resp;
      end
      if (s_axi_bready) begin
        bvalid_next = 1'b0;
      end
    end
  end

  // control state
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      burst_valid_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      last_target_reg <= {NUM_TGT{1'b0}};
      worst_reg <= `HDFE_AXI_RESP_OKAY;
      bvalid_reg <= 1'b0;
      bresp_reg <= `HDFE_AXI_RESP_OKAY;
    end else begin
      hold_valid_reg <= hold_valid_next;
      burst_valid_reg <= burst_valid_next;
      beat_valid_reg <= beat_valid_next;
      last_target_reg <= last_target_next;
      worst_reg <= worst_next;
      bvalid_reg <= bvalid_next;
      bresp_reg <= bresp_next;
    end
  end

  // payload
  always @(posedge clk) begin
    hold_id_reg <= hold_id_next;
    hold_addr_reg <= hold_addr_next;
    hold_len_reg <= hold_len_next;
    hold_bad_reg <= hold_bad_next;
    burst_id_reg <= burst_id_next;
    burst_addr_reg <= burst_addr_next;
    burst_count_reg <= burst_count_next;
    burst_bad_reg <= burst_bad_next;
    beat_target_reg <= beat_target_next;
    beat_addr_reg <= beat_addr_next;
    beat_wdata_reg <= beat_wdata_next;
    beat_wen_reg <= beat_wen_next;
    bid_reg <= bid_next;
  end

  assign s_axi_awready = rst_n & ~hold_valid_reg;
  assign s_axi_wready  = rst_n & beat_open;
  assign s_axi_bvalid  = rst_n & bvalid_reg;
  assign s_axi_bresp   = bresp_reg;
  assign s_axi_bid     = bid_reg;
  assign m_req_valid   = beat_valid_reg;
  assign m_req_target  = beat_target_reg;
  assign m_req_addr    = beat_addr_reg;
  assign m_req_wdata   = beat_wdata_reg;
  assign m_req_wen     = beat_wen_reg;

endmodule
