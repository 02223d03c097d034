`include "hdfe_defs.vh"

module hdfe_axi_window_rd #(
    parameter NUM_ANT    = 4,
    parameter NUM_LUT    = 12,
    parameter ID_W       = 4,
    parameter MAT_TARGET = 0
) (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [              ID_W-1:0] s_axi_arid,
    // low address bits unused, beats are decoded per 16-byte word
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `HDFE_AXI_ADDR_W-1:0] s_axi_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   7:0] s_axi_arlen,
    input  wire [                   2:0] s_axi_arsize,
    input  wire [                   1:0] s_axi_arburst,
    input  wire                          s_axi_arvalid,
    output wire                          s_axi_arready,
    output wire [              ID_W-1:0] s_axi_rid,
    output wire [  `HDFE_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                   1:0] s_axi_rresp,
    output wire                          s_axi_rlast,
    output wire                          s_axi_rvalid,
    input  wire                          s_axi_rready,
    output wire                          m_req_valid,
    input  wire                          m_req_ready,
    output wire [2*NUM_ANT+MAT_TARGET:0] m_req_target,
    output wire [  `HDFE_TGT_ADDR_W-1:0] m_req_addr,
    input  wire                          m_rsp_valid,
    input  wire                          m_rsp_err,
    input  wire [  `HDFE_AXI_DATA_W-1:0] m_rsp_rdata
);

  localparam NUM_TGT = 2 * NUM_ANT + 1 + MAT_TARGET;
  localparam WORD_W = `HDFE_AXI_ADDR_W - 4;
  localparam TGT_ADDR_W = `HDFE_TGT_ADDR_W;
  localparam DATA_W = `HDFE_AXI_DATA_W;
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
  reg  [   NUM_TGT-1:0] last_target_reg;
  reg  [   NUM_TGT-1:0] last_target_next;

  // response slots
  wire                  slot_room;
  wire                  fill_empty;
  wire                  fill_pop;
  wire [    SLOT_W-1:0] fill_slot;
  wire [    SLOT_W-1:0] head;
  wire                  head_done;
  wire [    RESP_W-1:0] head_resp;
  wire                  head_last;
  wire [      ID_W-1:0] head_id;

  // read data channel
  reg                   rvalid_reg;
  reg                   rvalid_next;
  reg  [    RESP_W-1:0] rresp_reg;
  reg  [    RESP_W-1:0] rresp_next;
  reg                   rlast_reg;
  reg                   rlast_next;
  reg  [      ID_W-1:0] rid_reg;
  reg  [      ID_W-1:0] rid_next;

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

  // beat flow
  wire ar_accept = s_axi_arvalid & s_axi_arready;
  wire beat_issue = beat_valid_reg & m_req_ready;
  wire beat_room = ~beat_valid_reg | m_req_ready;
  wire beat_error = burst_bad_reg | decode_hole;

  // issue to a new target only after the previous one has answered every request,
  // because the slots take one response a cycle
  wire target_free = fill_empty | (decode_target == last_target_reg);

  wire step = burst_valid_reg & slot_room & beat_room & (beat_error | target_free);
  wire burst_end = step & (burst_count_reg == 0);
  wire burst_load = hold_valid_reg & (~burst_valid_reg | burst_end);
  wire fill_push = step & ~beat_error;
  wire retire = head_done & (~rvalid_reg | s_axi_rready);

  wire [    RESP_W-1:0] step_resp =
      burst_bad_reg ? `HDFE_AXI_RESP_SLVERR :
      decode_hole ? `HDFE_AXI_RESP_DECERR : `HDFE_AXI_RESP_OKAY;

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
    if (ar_accept) begin
      hold_valid_next = 1'b1;
      hold_id_next = s_axi_arid;
      hold_addr_next = s_axi_araddr[`HDFE_AXI_ADDR_W-1:4];
      hold_len_next = s_axi_arlen;
      hold_bad_next = s_axi_arsize != `HDFE_AXI_SIZE_FULL || s_axi_arburst != `HDFE_AXI_BURST_INCR;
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
    beat_valid_next  = beat_valid_reg;
    beat_target_next = beat_target_reg;
    beat_addr_next   = beat_addr_reg;
    last_target_next = last_target_reg;
    if (fill_push) begin
      beat_valid_next  = 1'b1;
      beat_target_next = decode_target;
      beat_addr_next   = decode_addr;
      last_target_next = decode_target;
    end else if (beat_issue) begin
      beat_valid_next = 1'b0;
    end
  end

  always @* begin
    rvalid_next = rvalid_reg;
    rresp_next = rresp_reg;
    rlast_next = rlast_reg;
    rid_next = rid_reg;
    if (retire) begin
      rvalid_next = 1'b1;
      rresp_next = head_resp;
      rlast_next = head_last;
      rid_next = head_id;
    end else if (s_axi_rready) begin
      rvalid_next = 1'b0;
    end
  end

  // control state
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      burst_valid_reg <= 1'b0;
      beat_valid_reg <= 1'b0;
      last_target_reg <= {NUM_TGT{1'b0}};
      rvalid_reg <= 1'b0;
      rresp_reg <= `HDFE_AXI_RESP_OKAY;
      rlast_reg <= 1'b0;
    end else begin
      hold_valid_reg <= hold_valid_next;
      burst_valid_reg <= burst_valid_next;
      beat_valid_reg <= beat_valid_next;
      last_target_reg <= last_target_next;
      rvalid_reg <= rvalid_next;
      rresp_reg <= rresp_next;
      rlast_reg <= rlast_next;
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
    rid_reg <= rid_next;
  end

  // read data waits in the slot memory and is held there until the next beat
  hdfe_ram_1r1w #(
      .WIDTH (DATA_W),
      .DEPTH (SLOTS),
      .ADDR_W(SLOT_W)
  ) u_data (
      .clk    (clk),
      .rd_en  (retire),
      .rd_addr(head),
      .rd_data(s_axi_rdata),
      .wr_en  (fill_pop),
      .wr_addr(fill_slot),
      .wr_data(m_rsp_rdata)
  );

  assign s_axi_arready = rst_n & ~hold_valid_reg;
  assign s_axi_rvalid  = rst_n & rvalid_reg;
  assign s_axi_rresp   = rresp_reg;
  assign s_axi_rlast   = rlast_reg;
  assign s_axi_rid     = rid_reg;
  assign m_req_valid   = beat_valid_reg;
  assign m_req_target  = beat_target_reg;
  assign m_req_addr    = beat_addr_reg;

endmodule
