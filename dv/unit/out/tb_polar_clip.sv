`include "hdfe_defs.vh"

module tb_polar_clip;

  localparam int MAX_PAIRS = 65536;
  localparam int LINE_W = 16 + 8 + `HDFE_DAC_W;

  logic clk = 1'b0;
  logic rst_n;
  logic hw_rst_n;
  logic adv;
  logic [`HDFE_GRP_W-1:0] act_grp;
  logic [`HDFE_DAC_W-1:0] s_data;
  logic [`HDFE_SB_W-1:0] s_sb;
  logic [`HDFE_DAC_W-1:0] m_data;
  logic [`HDFE_SB_W-1:0] m_sb;
  logic [31:0] clip_count;

  logic [LINE_W-1:0] lines[MAX_PAIRS];
  string dir;
  int pairs;
  int stall;
  int seed;
  int next;
  int out_file;

  hdfe_polar_clip u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .hw_rst_n  (hw_rst_n),
      .adv       (adv),
      .act_grp   (act_grp),
      .s_data    (s_data),
      .s_sb      (s_sb),
      .m_data    (m_data),
      .m_sb      (m_sb),
      .clip_count(clip_count)
  );

  always #1 clk = ~clk;

  assign s_data = (next < pairs) ? lines[next][`HDFE_DAC_W-1:0] : '0;
  assign s_sb   = (next < pairs) ? lines[next][`HDFE_DAC_W+:`HDFE_SB_W] : '0;

  // the ceiling of a token line is the active value while that line waits
  always_comb begin
    act_grp = '0;
    act_grp[`HDFE_GRP_CLIP_CEIL*32+:16] = (next < pairs) ? lines[next][LINE_W-1-:16] : 16'h7fff;
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("pairs=%d", pairs)) $fatal(1, "no +pairs");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({dir, "/in.hex"}, lines, 0, pairs - 1);
    out_file = $fopen({dir, "/out.hex"}, "w");
    next = 0;
    adv = 1'b0;
    rst_n = 1'b0;
    hw_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    hw_rst_n <= 1'b1;

    // one log line per advance, taken from the outputs presented during it
    @(negedge clk);
    while (next < pairs) begin
      adv = ($urandom % 100) >= stall;
      if (adv) $fdisplay(out_file, "%02x %016x %08x", m_sb, m_data, clip_count);
      @(negedge clk);
      if (adv) next++;
    end
    adv = 1'b0;
    $fclose(out_file);
    $display("TB_POLAR_CLIP PASS");
    $finish;
  end

endmodule
