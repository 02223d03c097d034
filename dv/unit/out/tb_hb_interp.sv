`include "hdfe_defs.vh"

module tb_hb_interp;

  localparam int MAX_SAMPLES = 65536;
  localparam int LINE_W = 8 + `HDFE_CPLX_W;

  logic clk = 1'b0;
  logic rst_n;
  logic adv;
  logic [`HDFE_CPLX_W-1:0] s_data;
  logic [`HDFE_SB_W-1:0] s_sb;
  logic [`HDFE_DAC_W-1:0] m_data;
  logic [`HDFE_SB_W-1:0] m_sb;

  logic [LINE_W-1:0] lines[MAX_SAMPLES];
  string dir;
  int samples;
  int stall;
  int seed;
  int next;
  int out_file;

  hdfe_hb_interp u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .adv   (adv),
      .s_data(s_data),
      .s_sb  (s_sb),
      .m_data(m_data),
      .m_sb  (m_sb)
  );

  always #1 clk = ~clk;

  assign s_data = (next < samples) ? lines[next][`HDFE_CPLX_W-1:0] : '0;
  assign s_sb   = (next < samples) ? lines[next][`HDFE_CPLX_W+:`HDFE_SB_W] : '0;

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("samples=%d", samples)) $fatal(1, "no +samples");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $readmemh({dir, "/in.hex"}, lines, 0, samples - 1);
    out_file = $fopen({dir, "/out.hex"}, "w");
    next = 0;
    adv = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // one log line per advance, taken from the outputs presented during it
    @(negedge clk);
    while (next < samples) begin
      adv = ($urandom % 100) >= stall;
      if (adv) $fdisplay(out_file, "%02x %016x", m_sb, m_data);
      @(negedge clk);
      if (adv) next++;
    end
    adv = 1'b0;
    $fclose(out_file);
    $display("TB_HB_INTERP PASS");
    $finish;
  end

endmodule
