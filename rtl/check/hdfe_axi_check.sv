module hdfe_axi_check #(
    parameter int ID_W    = 4,
    parameter int NUM_TGT = 9,
    parameter int TRACK   = 64  // power of two
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [       ID_W-1:0] s_axi_awid,
    input logic [           23:0] s_axi_awaddr,
    input logic [            7:0] s_axi_awlen,
    input logic [            2:0] s_axi_awsize,
    input logic [            1:0] s_axi_awburst,
    input logic                   s_axi_awvalid,
    input logic                   s_axi_awready,
    input logic [          127:0] s_axi_wdata,
    input logic [           15:0] s_axi_wstrb,
    input logic                   s_axi_wlast,
    input logic                   s_axi_wvalid,
    input logic                   s_axi_wready,
    input logic [       ID_W-1:0] s_axi_bid,
    input logic [            1:0] s_axi_bresp,
    input logic                   s_axi_bvalid,
    input logic                   s_axi_bready,
    input logic [       ID_W-1:0] s_axi_arid,
    input logic [           23:0] s_axi_araddr,
    input logic [            7:0] s_axi_arlen,
    input logic [            2:0] s_axi_arsize,
    input logic [            1:0] s_axi_arburst,
    input logic                   s_axi_arvalid,
    input logic                   s_axi_arready,
    input logic [       ID_W-1:0] s_axi_rid,
    input logic [          127:0] s_axi_rdata,
    input logic [            1:0] s_axi_rresp,
    input logic                   s_axi_rlast,
    input logic                   s_axi_rvalid,
    input logic                   s_axi_rready,
    input logic [    NUM_TGT-1:0] m_tgt_req_valid,
    input logic [    NUM_TGT-1:0] m_tgt_req_ready,
    input logic [    NUM_TGT-1:0] m_tgt_req_write,
    input logic [ 14*NUM_TGT-1:0] m_tgt_req_addr,
    input logic [128*NUM_TGT-1:0] m_tgt_req_wdata,
    input logic [  4*NUM_TGT-1:0] m_tgt_req_wen
);

  localparam int PTR_W = $clog2(TRACK);

  // burst trackers
  logic [ID_W-1:0] aw_id_q[TRACK];
  logic [7:0] aw_len_q[TRACK];
  logic [ID_W-1:0] ar_id_q[TRACK];
  logic [7:0] ar_len_q[TRACK];
  logic [PTR_W:0] aw_count;
  logic [PTR_W:0] w_count;
  logic [PTR_W:0] b_count;
  logic [PTR_W:0] ar_count;
  logic [PTR_W:0] r_count;
  logic [7:0] w_beat;
  logic [7:0] r_beat;

  wire aw_fire = s_axi_awvalid && s_axi_awready;
  wire w_fire = s_axi_wvalid && s_axi_wready;
  wire b_fire = s_axi_bvalid && s_axi_bready;
  wire ar_fire = s_axi_arvalid && s_axi_arready;
  wire r_fire = s_axi_rvalid && s_axi_rready;
  wire [7:0] w_len = aw_len_q[w_count[PTR_W-1:0]];
  wire [ID_W-1:0] b_expect_id = aw_id_q[b_count[PTR_W-1:0]];
  wire [7:0] r_len = ar_len_q[r_count[PTR_W-1:0]];
  wire [ID_W-1:0] r_expect_id = ar_id_q[r_count[PTR_W-1:0]];
  wire w_burst_open = aw_count != w_count;
  wire w_burst_end = w_fire && w_beat == w_len;
  wire b_owed = w_count != b_count;
  wire r_owed = ar_count != r_count;
  wire [PTR_W:0] aw_open = aw_count - b_count;
  wire [PTR_W:0] ar_open = ar_count - r_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
      w_beat   <= '0;
      r_beat   <= '0;
    end else begin
      if (aw_fire) begin
        aw_id_q[aw_count[PTR_W-1:0]] <= s_axi_awid;
        aw_len_q[aw_count[PTR_W-1:0]] <= s_axi_awlen;
        aw_count <= aw_count + 1'b1;
      end
      if (w_fire) begin
        w_beat  <= w_burst_end ? 8'd0 : w_beat + 1'b1;
        w_count <= w_count + {{PTR_W{1'b0}}, w_burst_end};
      end
      if (b_fire) begin
        b_count <= b_count + 1'b1;
      end
      if (ar_fire) begin
        ar_id_q[ar_count[PTR_W-1:0]] <= s_axi_arid;
        ar_len_q[ar_count[PTR_W-1:0]] <= s_axi_arlen;
        ar_count <= ar_count + 1'b1;
      end
      if (r_fire) begin
        r_beat  <= s_axi_rlast ? 8'd0 : r_beat + 1'b1;
        r_count <= r_count + {{PTR_W{1'b0}}, s_axi_rlast};
      end
    end
  end

  // valid held until ready with stable payload
  property p_aw_held;
    @(posedge clk) disable iff (!rst_n)
    s_axi_awvalid && !s_axi_awready |=> s_axi_awvalid &&
        $stable(
        {s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst}
    );
  endproperty

  property p_w_held;
    @(posedge clk) disable iff (!rst_n) s_axi_wvalid && !s_axi_wready |=> s_axi_wvalid && $stable(
        {s_axi_wdata, s_axi_wstrb, s_axi_wlast}
    );
  endproperty

  property p_b_held;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid && !s_axi_bready |=> s_axi_bvalid && $stable(
        {s_axi_bid, s_axi_bresp}
    );
  endproperty

  property p_ar_held;
    @(posedge clk) disable iff (!rst_n)
    s_axi_arvalid && !s_axi_arready |=> s_axi_arvalid &&
        $stable(
        {s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst}
    );
  endproperty

  property p_r_held;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid && !s_axi_rready |=> s_axi_rvalid && $stable(
        {s_axi_rid, s_axi_rdata, s_axi_rresp, s_axi_rlast}
    );
  endproperty

  // write bursts
  property p_w_after_aw;
    @(posedge clk) disable iff (!rst_n) w_fire |-> w_burst_open;
  endproperty

  property p_w_last_on_len;
    @(posedge clk) disable iff (!rst_n) w_fire |-> s_axi_wlast == (w_beat == w_len);
  endproperty

  property p_b_after_burst;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> b_owed;
  endproperty

  property p_b_id_match;
    @(posedge clk) disable iff (!rst_n) s_axi_bvalid |-> s_axi_bid == b_expect_id;
  endproperty

  // read bursts
  property p_r_after_ar;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> r_owed;
  endproperty

  property p_r_id_match;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rid == r_expect_id;
  endproperty

  property p_r_last_on_len;
    @(posedge clk) disable iff (!rst_n) s_axi_rvalid |-> s_axi_rlast == (r_beat == r_len);
  endproperty

  property p_tracker_room;
    @(posedge clk) disable iff (!rst_n) !aw_open[PTR_W] && !ar_open[PTR_W];
  endproperty

  // nothing is accepted or presented in reset
  property p_quiet_in_reset;
    @(posedge clk)
    !rst_n |-> !s_axi_awready && !s_axi_wready && !s_axi_arready &&
        !s_axi_bvalid && !s_axi_rvalid && m_tgt_req_valid == '0;
  endproperty

  aw_held :
  assert property (p_aw_held)
  else $error("aw payload changed before awready");
  w_held :
  assert property (p_w_held)
  else $error("w payload changed before wready");
  b_held :
  assert property (p_b_held)
  else $error("b payload changed before bready");
  ar_held :
  assert property (p_ar_held)
  else $error("ar payload changed before arready");
  r_held :
  assert property (p_r_held)
  else $error("r payload changed before rready");
  w_after_aw :
  assert property (p_w_after_aw)
  else $error("w beat taken with no open burst");
  w_last_on_len :
  assert property (p_w_last_on_len)
  else $error("wlast does not match awlen");
  b_after_burst :
  assert property (p_b_after_burst)
  else $error("b with no finished burst");
  b_id_match :
  assert property (p_b_id_match)
  else $error("bid differs from awid");
  r_after_ar :
  assert property (p_r_after_ar)
  else $error("r beat with no open burst");
  r_id_match :
  assert property (p_r_id_match)
  else $error("rid differs from arid");
  r_last_on_len :
  assert property (p_r_last_on_len)
  else $error("rlast does not match arlen");
  tracker_room :
  assert property (p_tracker_room)
  else $error("burst tracker overflow");
  quiet_in_reset :
  assert property (p_quiet_in_reset)
  else $error("handshake active in reset");

  // target requests hold until ready
  for (genvar tgt = 0; tgt < NUM_TGT; tgt++) begin : g_tgt
    // write data is shared by every port and only has meaning on a write
    property p_tgt_held;
      @(posedge clk) disable iff (!rst_n)
      m_tgt_req_valid[tgt] && !m_tgt_req_ready[tgt] |=> m_tgt_req_valid[tgt] &&
          $stable(
          {m_tgt_req_write[tgt], m_tgt_req_addr[14*tgt+:14], m_tgt_req_wen[4*tgt+:4]}
      ) && (!m_tgt_req_write[tgt] || $stable(
          m_tgt_req_wdata[128*tgt+:128]
      ));
    endproperty

    tgt_held :
    assert property (p_tgt_held)
    else $error("target %0d request changed before ready", tgt);
  end

endmodule

bind hdfe_axi_window hdfe_axi_check #(
    .ID_W   (ID_W),
    .NUM_TGT(2 * NUM_ANT + 1 + MAT_TARGET)
) u_axi_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axi_awid     (s_axi_awid),
    .s_axi_awaddr   (s_axi_awaddr),
    .s_axi_awlen    (s_axi_awlen),
    .s_axi_awsize   (s_axi_awsize),
    .s_axi_awburst  (s_axi_awburst),
    .s_axi_awvalid  (s_axi_awvalid),
    .s_axi_awready  (s_axi_awready),
    .s_axi_wdata    (s_axi_wdata),
    .s_axi_wstrb    (s_axi_wstrb),
    .s_axi_wlast    (s_axi_wlast),
    .s_axi_wvalid   (s_axi_wvalid),
    .s_axi_wready   (s_axi_wready),
    .s_axi_bid      (s_axi_bid),
    .s_axi_bresp    (s_axi_bresp),
    .s_axi_bvalid   (s_axi_bvalid),
    .s_axi_bready   (s_axi_bready),
    .s_axi_arid     (s_axi_arid),
    .s_axi_araddr   (s_axi_araddr),
    .s_axi_arlen    (s_axi_arlen),
    .s_axi_arsize   (s_axi_arsize),
    .s_axi_arburst  (s_axi_arburst),
    .s_axi_arvalid  (s_axi_arvalid),
    .s_axi_arready  (s_axi_arready),
    .s_axi_rid      (s_axi_rid),
    .s_axi_rdata    (s_axi_rdata),
    .s_axi_rresp    (s_axi_rresp),
    .s_axi_rlast    (s_axi_rlast),
    .s_axi_rvalid   (s_axi_rvalid),
    .s_axi_rready   (s_axi_rready),
    .m_tgt_req_valid(m_tgt_req_valid),
    .m_tgt_req_ready(m_tgt_req_ready),
    .m_tgt_req_write(m_tgt_req_write),
    .m_tgt_req_addr (m_tgt_req_addr),
    .m_tgt_req_wdata(m_tgt_req_wdata),
    .m_tgt_req_wen  (m_tgt_req_wen)
);
