`include "hdfe_defs.vh"

module tb_tx_output;

  localparam int MAX_PAIRS = 65536;
  localparam int LINE_W = 3 * 32 + 8 + `HDFE_DAC_W;

  logic clk = 1'b0;
  logic rst_n;
  logic adv;
  logic [`HDFE_GRP_W-1:0] act_grp;
  logic [`HDFE_DAC_W-1:0] s_data;
  logic [`HDFE_SB_W-1:0] s_sb;
  logic [`HDFE_DAC_W-1:0] m_axis_tdata;
  logic m_axis_tvalid;
  logic m_axis_tready;
  logic room_q;
  logic exit_tok;
  logic exit_flip;
  logic out_quiet;

  logic [LINE_W-1:0] lines[MAX_PAIRS];
  logic [LINE_W-1:0] line;
  string dir;
  int pairs;
  int stall;
  int ready;
  int seed;
  int next;
  int out_file;
  bit want;

  hdfe_tx_output u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adv          (adv),
      .act_grp      (act_grp),
      .s_data       (s_data),
      .s_sb         (s_sb),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .room_q       (room_q),
      .exit_tok     (exit_tok),
      .exit_flip    (exit_flip),
      .out_quiet    (out_quiet)
  );

  always #5 clk = ~clk;

  assign line   = (next < pairs) ? lines[next] : '0;
  assign s_data = line[`HDFE_DAC_W-1:0];
  assign s_sb   = line[`HDFE_DAC_W+:`HDFE_SB_W];

  // settings of the waiting line are the active group
  always_comb begin
    act_grp                            = '0;
    act_grp[`HDFE_GRP_TRIM*32+:32]     = (next < pairs) ? line[LINE_W-1-:32] : 32'h4000;
    act_grp[`HDFE_GRP_OUT_CTRL*32+:32] = (next < pairs) ? line[LINE_W-33-:32] : 32'd1;
    act_grp[`HDFE_GRP_OUT_RAMP*32+:32] = (next < pairs) ? line[LINE_W-65-:32] : 32'd64;
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("pairs=%d", pairs)) $fatal(1, "no +pairs");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("ready=%d", ready)) ready = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({dir, "/in.hex"}, lines, 0, pairs - 1);
    out_file = $fopen({dir, "/out.hex"}, "w");
    next = 0;
    adv = 1'b0;
    m_axis_tready = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // adv follows room_q as the path would, tready is random
    @(negedge clk);
    while (next < pairs) begin
      want = ($urandom % 100) >= stall;
      adv = want && room_q;
      m_axis_tready = ($urandom % 100) >= ready;
      #1;
      if (adv) $fdisplay(out_file, "push %0d %0d", exit_tok, exit_flip);
      if (m_axis_tvalid && m_axis_tready) $fdisplay(out_file, "beat %016x", m_axis_tdata);
      @(negedge clk);
      if (adv) next++;
    end
    adv = 1'b0;
    repeat (8) begin
      m_axis_tready = 1'b1;
      if (m_axis_tvalid) $fdisplay(out_file, "beat %016x", m_axis_tdata);
      @(negedge clk);
    end
    $fclose(out_file);
    $display("TB_TX_OUTPUT PASS");
    $finish;
  end

endmodule
