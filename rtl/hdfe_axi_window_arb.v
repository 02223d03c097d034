`include "hdfe_defs.vh"

module hdfe_axi_window_arb #(
    parameter NUM_ANT    = 4,
    parameter MAT_TARGET = 0
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire                                                 s_rd_req_valid,
    output wire                                                 s_rd_req_ready,
    input  wire [                       2*NUM_ANT+MAT_TARGET:0] s_rd_req_target,
    input  wire [                         `HDFE_TGT_ADDR_W-1:0] s_rd_req_addr,
    output wire                                                 s_rd_rsp_valid,
    output wire                                                 s_rd_rsp_err,
    output wire [                         `HDFE_AXI_DATA_W-1:0] s_rd_rsp_rdata,
    input  wire                                                 s_wr_req_valid,
    output wire                                                 s_wr_req_ready,
    input  wire [                       2*NUM_ANT+MAT_TARGET:0] s_wr_req_target,
    input  wire [                         `HDFE_TGT_ADDR_W-1:0] s_wr_req_addr,
    input  wire [                         `HDFE_AXI_DATA_W-1:0] s_wr_req_wdata,
    input  wire [                                          3:0] s_wr_req_wen,
    output wire                                                 s_wr_rsp_valid,
    output wire                                                 s_wr_rsp_err,
    output wire [                       2*NUM_ANT+MAT_TARGET:0] m_tgt_req_valid,
    input  wire [                       2*NUM_ANT+MAT_TARGET:0] m_tgt_req_ready,
    output wire [                       2*NUM_ANT+MAT_TARGET:0] m_tgt_req_write,
    output wire [`HDFE_TGT_ADDR_W*(2*NUM_ANT+1+MAT_TARGET)-1:0] m_tgt_req_addr,
    output wire [`HDFE_AXI_DATA_W*(2*NUM_ANT+1+MAT_TARGET)-1:0] m_tgt_req_wdata,
    output wire [               4*(2*NUM_ANT+1+MAT_TARGET)-1:0] m_tgt_req_wen,
    input  wire [                       2*NUM_ANT+MAT_TARGET:0] m_tgt_rsp_valid,
    input  wire [`HDFE_AXI_DATA_W*(2*NUM_ANT+1+MAT_TARGET)-1:0] m_tgt_rsp_rdata,
    input  wire [                       2*NUM_ANT+MAT_TARGET:0] m_tgt_rsp_err
);

  localparam NUM_TGT = 2 * NUM_ANT + 1 + MAT_TARGET;
  localparam TGT_ADDR_W = `HDFE_TGT_ADDR_W;
  localparam DATA_W = `HDFE_AXI_DATA_W;

  // one port can hold every open slot of both engines, 8 each
  localparam OPEN_MAX = 16;
  localparam OPEN_W = 4;

  // engine arbitration
  reg rd_lock_reg;
  reg wr_lock_reg;
  reg wr_first_reg;
  reg wr_first_next;

  wire clash = s_rd_req_valid & s_wr_req_valid & (|(s_rd_req_target & s_wr_req_target));

  // a request left waiting keeps the port until it is taken, to hold valid and payload stable
  wire rd_wins = rd_lock_reg | (~wr_lock_reg & ~wr_first_reg);
  wire rd_go = rst_n & s_rd_req_valid & (~clash | rd_wins);
  wire wr_go = rst_n & s_wr_req_valid & (~clash | ~rd_wins);
  wire [NUM_TGT-1:0] rd_sel = {NUM_TGT{rd_go}} & s_rd_req_target;
  wire [NUM_TGT-1:0] wr_sel = {NUM_TGT{wr_go}} & s_wr_req_target;
  wire rd_accept = |(rd_sel & m_tgt_req_ready);
  wire wr_accept = |(wr_sel & m_tgt_req_ready);
  wire rd_lock_next = rd_go & ~rd_accept;
  wire wr_lock_next = wr_go & ~wr_accept;

  // the engine that lost a shared port goes first next time
  always @* begin
    wr_first_next = wr_first_reg;
    if (clash & rd_accept) begin
      wr_first_next = 1'b1;
    end else if (clash & wr_accept) begin
      wr_first_next = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_lock_reg  <= 1'b0;
      wr_lock_reg  <= 1'b0;
      wr_first_reg <= 1'b0;
    end else begin
      rd_lock_reg  <= rd_lock_next;
      wr_lock_reg  <= wr_lock_next;
      wr_first_reg <= wr_first_next;
    end
  end

  // target ports and response routing
  wire [NUM_TGT-1:0] rd_hit;
  wire [NUM_TGT-1:0] wr_hit;
  wire [ DATA_W-1:0] rd_data_part[0:NUM_TGT];

  assign rd_data_part[0] = {DATA_W{1'b0}};

  genvar tgt;
  generate
    for (tgt = 0; tgt < NUM_TGT; tgt = tgt + 1) begin : g_tgt
      reg  [OPEN_MAX-1:0] open_write_reg;
      reg  [OPEN_MAX-1:0] open_write_next;
      reg  [  OPEN_W-1:0] open_head_reg;
      reg  [  OPEN_W-1:0] open_tail_reg;
      reg  [    OPEN_W:0] open_count_reg;
      wire [  OPEN_W-1:0] open_head_next;
      wire [  OPEN_W-1:0] open_tail_next;
      wire [    OPEN_W:0] open_count_next;

      wire                push = (rd_sel[tgt] | wr_sel[tgt]) & m_tgt_req_ready[tgt];

      // a response with nothing open is dropped
      wire                pop = m_tgt_rsp_valid[tgt] & (open_count_reg != 0);
      wire                head_write = open_write_reg[open_head_reg];

      assign open_head_next  = open_head_reg + {{(OPEN_W - 1) {1'b0}}, pop};
      assign open_tail_next  = open_tail_reg + {{(OPEN_W - 1) {1'b0}}, push};
      assign open_count_next = open_count_reg + {{OPEN_W{1'b0}}, push} - {{OPEN_W{1'b0}}, pop};

      always @* begin
        open_write_next = open_write_reg;
        if (push) begin
          open_write_next[open_tail_reg] = wr_sel[tgt];
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          open_head_reg  <= {OPEN_W{1'b0}};
          open_tail_reg  <= {OPEN_W{1'b0}};
          open_count_reg <= {(OPEN_W + 1) {1'b0}};
        end else begin
          open_head_reg  <= open_head_next;
          open_tail_reg  <= open_tail_next;
          open_count_reg <= open_count_next;
        end
      end

      always @(posedge clk) begin
        open_write_reg <= open_write_next;
      end

      assign rd_hit[tgt] = pop & ~head_write;
      assign wr_hit[tgt] = pop & head_write;
      assign rd_data_part[tgt+1] = rd_data_part[tgt] |
          ({DATA_W{rd_hit[tgt]}} & m_tgt_rsp_rdata[tgt*DATA_W+:DATA_W]);

      assign m_tgt_req_valid[tgt] = rd_sel[tgt] | wr_sel[tgt];
      assign m_tgt_req_write[tgt] = wr_sel[tgt];
      assign m_tgt_req_addr[tgt*TGT_ADDR_W+:TGT_ADDR_W] =
          wr_sel[tgt] ? s_wr_req_addr : s_rd_req_addr;
      assign m_tgt_req_wdata[tgt*DATA_W+:DATA_W] = s_wr_req_wdata;
      assign m_tgt_req_wen[tgt*4+:4] = {4{wr_sel[tgt]}} & s_wr_req_wen;
    end
  endgenerate

  assign s_rd_req_ready = rd_accept;
  assign s_wr_req_ready = wr_accept;
  assign s_rd_rsp_valid = |rd_hit;
  assign s_rd_rsp_err   = |(rd_hit & m_tgt_rsp_err);
  assign s_rd_rsp_rdata = rd_data_part[NUM_TGT];
  assign s_wr_rsp_valid = |wr_hit;
  assign s_wr_rsp_err   = |(wr_hit & m_tgt_rsp_err);

endmodule
