`include "hdfe_defs.vh"

module tb_tx_output;

  localparam int MAX_PAIRS = 65536;
  localparam int LINE_W = 5 * 32 + 8 + `HDFE_DAC_W;
  localparam int BINS = `HDFE_CCDF_BINS;
  localparam int CYCLES_PER_PAIR = 100;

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
  logic hw_rst_n;
  logic fault_clear;
  logic fault;
  logic ev_overpower;
  logic [31:0] meter_len;
  logic [BINS*32-1:0] ccdf_thresh;
  logic ready_clear;
  logic overrun_clear;
  logic meter_ready;
  logic meter_overrun;
  logic [`HDFE_METER_SNAP_W-1:0] meter_snap;
  logic ev_meter;
  int clear_at;
  int reset_at;
  int ack_delay;
  int ack_count;
  int pushes;
  bit cleared;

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
  int cycles = 0;

  hdfe_tx_output u_dut (
      .clk          (clk),
      .hw_rst_n     (hw_rst_n),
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
      .out_quiet    (out_quiet),
      .fault_clear  (fault_clear),
      .fault        (fault),
      .ev_overpower (ev_overpower),
      .meter_len    (meter_len),
      .ccdf_thresh  (ccdf_thresh),
      .ready_clear  (ready_clear),
      .overrun_clear(overrun_clear),
      .meter_ready  (meter_ready),
      .meter_overrun(meter_overrun),
      .meter_snap   (meter_snap),
      .ev_meter     (ev_meter)
  );

  always #5 clk = ~clk;

  // snapshot contents, logged once the registers have taken them
  logic snap_due = 1'b0;

  always @(posedge clk) begin
    snap_due <= ev_meter;
    if (snap_due) begin
      $fwrite(out_file, "window %0d %0d %0d", meter_snap[31:0], meter_snap[95:32],
              meter_snap[127:96]);
      for (int bin = 0; bin < BINS; bin++) $fwrite(out_file, " %0d", meter_snap[128+32*bin+:32]);
      $fwrite(out_file, "\n");
    end
  end

  // cycle watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (pairs > 0 && cycles > CYCLES_PER_PAIR * pairs + 1000) begin
      $fatal(1, "watchdog: %0d of %0d pairs taken after %0d cycles", next, pairs, cycles);
    end
  end

  assign line   = (next < pairs) ? lines[next] : '0;
  assign s_data = line[`HDFE_DAC_W-1:0];
  assign s_sb   = line[`HDFE_DAC_W+:`HDFE_SB_W];

  // settings of the waiting line are the active group
  always_comb begin
    act_grp                              = '0;
    act_grp[`HDFE_GRP_OVP_CTRL*32+:32]   = (next < pairs) ? line[LINE_W-1-:32] : 32'd0;
    act_grp[`HDFE_GRP_OVP_THRESH*32+:32] = (next < pairs) ? line[LINE_W-33-:32] : 32'd0;
    act_grp[`HDFE_GRP_TRIM*32+:32]       = (next < pairs) ? line[LINE_W-65-:32] : 32'h4000;
    act_grp[`HDFE_GRP_OUT_CTRL*32+:32]   = (next < pairs) ? line[LINE_W-97-:32] : 32'd1;
    act_grp[`HDFE_GRP_OUT_RAMP*32+:32]   = (next < pairs) ? line[LINE_W-129-:32] : 32'd64;
  end

  initial begin
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("pairs=%d", pairs)) $fatal(1, "no +pairs");
    if (!$value$plusargs("stall=%d", stall)) stall = 0;
    if (!$value$plusargs("ready=%d", ready)) ready = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("meterlen=%d", meter_len)) meter_len = 32'h0001_0000;
    if (!$value$plusargs("clear=%d", clear_at)) clear_at = -1;
    if (!$value$plusargs("reset=%d", reset_at)) reset_at = -1;
    if (!$value$plusargs("ack=%d", ack_delay)) ack_delay = 2;
    for (int bin = 0; bin < BINS; bin++) begin
      int value;
      if (!$value$plusargs($sformatf("ccdf%0d=%%d", bin), value)) value = 0;
      ccdf_thresh[bin*32+:32] = value;
    end
    void'($urandom(seed));
    $readmemh({dir, "/in.hex"}, lines, 0, pairs - 1);
    out_file = $fopen({dir, "/out.hex"}, "w");
    next = 0;
    pushes = 0;
    cleared = 1'b0;
    ack_count = 0;
    adv = 1'b0;
    m_axis_tready = 1'b0;
    fault_clear = 1'b0;
    ready_clear = 1'b0;
    overrun_clear = 1'b0;
    rst_n = 1'b0;
    hw_rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    hw_rst_n <= 1'b1;

    // adv follows room_q as the path would, tready is random
    @(negedge clk);
    while (next < pairs) begin
      want = ($urandom % 100) >= stall;
      adv = want && room_q;
      m_axis_tready = ($urandom % 100) >= ready;

      // a path reset whose first cycle advances ends the run
      if (pushes == reset_at && room_q) begin
        adv   = 1'b1;
        rst_n = 1'b0;
      end

      // software: clear the fault on one push, take every snapshot after a delay
      fault_clear = adv && !cleared && clear_at >= 0 && pushes == clear_at;
      if (fault_clear) cleared = 1'b1;
      ready_clear = 1'b0;
      if (meter_ready) begin
        if (ack_count == ack_delay) begin
          ready_clear = 1'b1;
          ack_count   = 0;
        end else begin
          ack_count++;
        end
      end
      #1;
      if (adv) $fdisplay(out_file, "push %0d %0d", exit_tok, exit_flip);
      if (m_axis_tvalid && m_axis_tready) $fdisplay(out_file, "beat %016x", m_axis_tdata);
      if (ev_overpower) $fdisplay(out_file, "fire %0d", pushes);
      if (fault_clear) $fdisplay(out_file, "clear %0d %0d", pushes, fault);
      if (ev_meter) $fdisplay(out_file, "snap %0d", pushes);
      if (!rst_n) $fdisplay(out_file, "reset %0d %0d", pushes, adv);
      @(negedge clk);
      if (adv) begin
        next++;
        pushes++;
      end
      if (!rst_n) break;
    end
    adv = 1'b0;
    repeat (8) begin
      m_axis_tready = 1'b1;
      if (m_axis_tvalid) $fdisplay(out_file, "beat %016x", m_axis_tdata);
      @(negedge clk);
    end
    $fdisplay(out_file, "status %0d %0d", fault, meter_overrun);
    $fclose(out_file);
    $display("TB_TX_OUTPUT PASS");
    $finish;
  end

endmodule
