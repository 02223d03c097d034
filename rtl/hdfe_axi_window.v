`include "hdfe_defs.vh"

module hdfe_axi_window #(
    parameter NUM_ANT    = 4,
    parameter NUM_LUT    = 12,
    parameter ID_W       = 4,
    parameter MAT_TARGET = 0
) (
    input  wire                                                 clk,
    input  wire                                                 rst_n,
    input  wire [                                     ID_W-1:0] s_axi_awid,
    input  wire [                         `HDFE_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                                          7:0] s_axi_awlen,
    input  wire [                                          2:0] s_axi_awsize,
    input  wire [                                          1:0] s_axi_awburst,
    input  wire                                                 s_axi_awvalid,
    output wire                                                 s_axi_awready,
    input  wire [                         `HDFE_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [                         `HDFE_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                                                 s_axi_wlast,
    input  wire                                                 s_axi_wvalid,
    output wire                                                 s_axi_wready,
    output wire [                                     ID_W-1:0] s_axi_bid,
    output wire [                                          1:0] s_axi_bresp,
    output wire                                                 s_axi_bvalid,
    input  wire                                                 s_axi_bready,
    input  wire [                                     ID_W-1:0] s_axi_arid,
    input  wire [                         `HDFE_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                                          7:0] s_axi_arlen,
    input  wire [                                          2:0] s_axi_arsize,
    input  wire [                                          1:0] s_axi_arburst,
    input  wire                                                 s_axi_arvalid,
    output wire                                                 s_axi_arready,
    output wire [                                     ID_W-1:0] s_axi_rid,
    output wire [                         `HDFE_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                                          1:0] s_axi_rresp,
    output wire                                                 s_axi_rlast,
    output wire                                                 s_axi_rvalid,
    input  wire                                                 s_axi_rready,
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

  wire                  rd_req_valid;
  wire                  rd_req_ready;
  wire [   NUM_TGT-1:0] rd_req_target;
  wire [TGT_ADDR_W-1:0] rd_req_addr;
  wire                  rd_rsp_valid;
  wire                  rd_rsp_err;
  wire [    DATA_W-1:0] rd_rsp_rdata;
  wire                  wr_req_valid;
  wire                  wr_req_ready;
  wire [   NUM_TGT-1:0] wr_req_target;
  wire [TGT_ADDR_W-1:0] wr_req_addr;
  wire [    DATA_W-1:0] wr_req_wdata;
  wire [           3:0] wr_req_wen;
  wire                  wr_rsp_valid;
  wire                  wr_rsp_err;

  hdfe_axi_window_rd #(
      .NUM_ANT(NUM_ANT),
      .NUM_LUT(NUM_LUT),
      .ID_W   (ID_W),
      .MAT_TARGET(MAT_TARGET)
  ) u_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .m_req_valid  (rd_req_valid),
      .m_req_ready  (rd_req_ready),
      .m_req_target (rd_req_target),
      .m_req_addr   (rd_req_addr),
      .m_rsp_valid  (rd_rsp_valid),
      .m_rsp_err    (rd_rsp_err),
      .m_rsp_rdata  (rd_rsp_rdata)
  );

  hdfe_axi_window_wr #(
      .NUM_ANT(NUM_ANT),
      .NUM_LUT(NUM_LUT),
      .ID_W   (ID_W),
      .MAT_TARGET(MAT_TARGET)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .m_req_valid  (wr_req_valid),
      .m_req_ready  (wr_req_ready),
      .m_req_target (wr_req_target),
      .m_req_addr   (wr_req_addr),
      .m_req_wdata  (wr_req_wdata),
      .m_req_wen    (wr_req_wen),
      .m_rsp_valid  (wr_rsp_valid),
      .m_rsp_err    (wr_rsp_err)
  );

  hdfe_axi_window_arb #(
      .NUM_ANT(NUM_ANT),
      .MAT_TARGET(MAT_TARGET)
  ) u_arb (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_rd_req_valid (rd_req_valid),
      .s_rd_req_ready (rd_req_ready),
      .s_rd_req_target(rd_req_target),
      .s_rd_req_addr  (rd_req_addr),
      .s_rd_rsp_valid (rd_rsp_valid),
      .s_rd_rsp_err   (rd_rsp_err),
      .s_rd_rsp_rdata (rd_rsp_rdata),
      .s_wr_req_valid (wr_req_valid),
      .s_wr_req_ready (wr_req_ready),
      .s_wr_req_target(wr_req_target),
      .s_wr_req_addr  (wr_req_addr),
      .s_wr_req_wdata (wr_req_wdata),
      .s_wr_req_wen   (wr_req_wen),
      .s_wr_rsp_valid (wr_rsp_valid),
      .s_wr_rsp_err   (wr_rsp_err),
      .m_tgt_req_valid(m_tgt_req_valid),
      .m_tgt_req_ready(m_tgt_req_ready),
      .m_tgt_req_write(m_tgt_req_write),
      .m_tgt_req_addr (m_tgt_req_addr),
      .m_tgt_req_wdata(m_tgt_req_wdata),
      .m_tgt_req_wen  (m_tgt_req_wen),
      .m_tgt_rsp_valid(m_tgt_rsp_valid),
      .m_tgt_rsp_rdata(m_tgt_rsp_rdata),
      .m_tgt_rsp_err  (m_tgt_rsp_err)
  );

endmodule
