`include "hdfe_defs.vh"

module tb_cfr_stage;

  parameter STAGE = 0;

  localparam LATENCY = 192;
  localparam MAX_SAMPLES = 65536;
  localparam QUEUE = 4096;
  localparam THRESH_WORD = (STAGE == 0) ? `HDFE_GRP_CFR1_THRESH : `HDFE_GRP_CFR2_THRESH;
  localparam CTRL_WORD = (STAGE == 0) ? `HDFE_GRP_CFR1_CTRL : `HDFE_GRP_CFR2_CTRL;

  localparam KIND_SAMPLE = 1;
  localparam KIND_COMMIT = 2;
  localparam KIND_BUS = 3;
  localparam KIND_QUIET = 4;
  localparam KIND_RESET = 5;
  localparam STUCK_LIMIT = 20000;
  localparam CYCLE_LIMIT = 2000000;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic                        hw_rst_n = 1'b0;
  logic                        room = 1'b0;
  logic                        adv;
  logic [     `HDFE_GRP_W-1:0] act_grp;
  logic                        tok_busy = 1'b0;

  logic [    `HDFE_CPLX_W-1:0] tdata = '0;
  logic                        tuser = 1'b0;
  logic                        tvalid = 1'b0;
  logic                        tready;
  logic                        slot_strobe = 1'b0;
  logic                        land_tok = 1'b0;
  logic                        land_flip = 1'b0;
  logic                        accept;
  logic                        accept_sos;
  logic                        ready_q;
  logic                        mark_enter;
  logic [`HDFE_APB_DATA_W-1:0] stall_count;
  logic [`HDFE_APB_DATA_W-1:0] gap_count;

  logic [    `HDFE_CPLX_W-1:0] stage_data;
  logic [      `HDFE_SB_W-1:0] stage_sb;
  logic [    `HDFE_CPLX_W-1:0] m_data;
  logic [      `HDFE_SB_W-1:0] m_sb;
  logic                        req_valid = 1'b0;
  logic                        req_ready;
  logic                        req_write = 1'b0;
  logic [                 6:0] req_addr = '0;
  logic [`HDFE_AXI_DATA_W-1:0] req_wdata = '0;
  logic [                 3:0] req_wen = '0;
  logic                        rsp_valid;
  logic [`HDFE_AXI_DATA_W-1:0] rsp_rdata;
  logic                        rsp_err;
  logic [`HDFE_APB_DATA_W-1:0] miss_count;

  always #1.356 clk = ~clk;

  assign adv = ready_q & room;

  hdfe_tx_ingress u_ingress (
      .clk          (clk),
      .rst_n        (rst_n),
      .hw_rst_n     (hw_rst_n),
      .s_axis_tdata (tdata),
      .s_axis_tuser (tuser),
      .s_axis_tvalid(tvalid),
      .s_axis_tready(tready),
      .slot_strobe  (slot_strobe),
      .accept       (accept),
      .accept_sos   (accept_sos),
      .land_tok     (land_tok),
      .land_flip    (land_flip),
      .adv          (adv),
      .ready_q      (ready_q),
      .m_data       (stage_data),
      .m_sb         (stage_sb),
      .mark_enter   (mark_enter),
      .stall_count  (stall_count),
      .gap_count    (gap_count)
  );

  hdfe_cfr_stage #(
      .STAGE(STAGE)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hw_rst_n         (hw_rst_n),
      .adv              (adv),
      .act_grp          (act_grp),
      .tok_busy         (tok_busy),
      .s_data           (stage_data),
      .s_sb             (stage_sb),
      .m_data           (m_data),
      .m_sb             (m_sb),
      .s_pulse_req_valid(req_valid),
      .s_pulse_req_ready(req_ready),
      .s_pulse_req_write(req_write),
      .s_pulse_req_addr (req_addr),
      .s_pulse_req_wdata(req_wdata),
      .s_pulse_req_wen  (req_wen),
      .s_pulse_rsp_valid(rsp_valid),
      .s_pulse_rsp_rdata(rsp_rdata),
      .s_pulse_rsp_err  (rsp_err),
      .miss_count       (miss_count)
  );

  // samples of the current reset epoch as they entered the stage
  logic   [`HDFE_CPLX_W-1:0] in_data               [MAX_SAMPLES];
  logic   [  `HDFE_SB_W-1:0] in_sb                 [MAX_SAMPLES];
  // sideband expected from the marking rules, per accepted sample
  logic   [  `HDFE_SB_W-1:0] expected_sb           [MAX_SAMPLES];

  // pending bus requests
  logic                      q_write               [      QUEUE];
  logic   [             6:0] q_addr                [      QUEUE];
  logic   [             3:0] q_wen                 [      QUEUE];
  logic   [           127:0] q_wdata               [      QUEUE];
  int                        q_head = 0;
  int                        q_tail = 0;
  int                        outstanding = 0;

  int                        fd_in;
  int                        fd_out;
  int                        errors = 0;
  int                        stall_percent = 0;
  int                        gap_percent = 0;
  int                        strobe_period = 0;
  int                        check_delay = 0;
  int                        no_bubble = 0;
  int                        seed = 1;
  int                        unused;
  string                     stim_name;
  string                     out_name;

  int                        epoch = 0;
  int                        taken = 0;
  int                        accepted = 0;
  int                        last_token = -1;
  bit                        have_sample = 1'b0;
  bit                        end_of_file = 1'b0;
  int                        reset_wait = 0;
  int                        reset_cycles = 0;
  bit                        reset_on_take = 1'b0;
  bit                        reset_take = 1'b0;
  bit                        take_in_reset = 1'b0;
  int                        idle_cycles = 0;
  int                        stuck_cycles = 0;
  int                        cycles = 0;
  logic   [            31:0] next_thresh;
  logic   [            31:0] next_ctrl;
  bit                        commit_armed = 1'b0;
  logic   [  `HDFE_SB_W-1:0] file_sb;
  logic   [`HDFE_CPLX_W-1:0] file_data;

  // decisions for the coming edge
  bit                        will_take = 1'b0;
  bit                        will_accept = 1'b0;
  bit                        will_bus = 1'b0;
  bit                        recheck = 1'b0;
  logic   [`HDFE_CPLX_W-1:0] take_data;
  logic   [  `HDFE_SB_W-1:0] take_sb;
  logic   [  `HDFE_SB_W-1:0] mark;

  // reference state of the marking rules and counters
  bit                        strobe_pending = 1'b0;
  bit                        force_next = 1'b1;
  bit                        started = 1'b0;
  longint                    stalls = 0;
  longint                    gaps = 0;
  longint                    stalls_before = 0;
  longint                    gaps_before = 0;

  int                        kind = 0;
  logic   [           127:0] field_a;
  logic   [           127:0] field_b;
  logic   [           127:0] field_c;
  logic   [           127:0] field_d;

  task automatic fail(input string text);
    errors++;
    if (errors <= 20) $display("ERROR %0t: %s", $time, text);
  endtask

  function automatic bit bus_idle();
    return q_head == q_tail && outstanding == 0 && !req_valid;
  endfunction

  // read lines until the next sample, handling commits and bus requests
  task automatic read_ahead();
    while (!have_sample && !end_of_file && reset_wait == 0) begin
      if (kind == KIND_QUIET && !bus_idle()) begin
        return;
      end
      if ($fscanf(fd_in, "%d %h %h %h %h\n", kind, field_a, field_b, field_c, field_d) != 5) begin
        end_of_file = 1'b1;
        return;
      end
      case (kind)
        KIND_SAMPLE: begin
          file_sb     = field_a[`HDFE_SB_W-1:0];
          file_data   = field_b[`HDFE_CPLX_W-1:0];
          have_sample = 1'b1;
        end
        KIND_COMMIT: begin
          next_thresh  = field_a[31:0];
          next_ctrl    = field_b[31:0];
          commit_armed = 1'b1;
        end
        KIND_BUS: begin
          q_write[q_tail] = field_a[0];
          q_addr[q_tail]  = field_b[6:0];
          q_wen[q_tail]   = field_c[3:0];
          q_wdata[q_tail] = field_d;
          q_tail          = (q_tail + 1) % QUEUE;
        end
        KIND_QUIET: begin
        end
        KIND_RESET: begin
          reset_wait    = int'(field_a);
          reset_on_take = field_b[0];
        end
        default: fail($sformatf("bad stimulus kind %0d", kind));
      endcase
    end
  endtask

  task automatic start_reset();
    rst_n         = 1'b0;
    reset_cycles  = reset_wait;
    reset_wait    = 0;
    reset_take    = reset_on_take;
    reset_on_take = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("STIM=%s", stim_name)) $fatal(1, "no +STIM");
    if (!$value$plusargs("OUT=%s", out_name)) $fatal(1, "no +OUT");
    unused = $value$plusargs("STALL=%d", stall_percent);
    unused = $value$plusargs("GAP=%d", gap_percent);
    unused = $value$plusargs("STROBE=%d", strobe_period);
    unused = $value$plusargs("CHECK_DELAY=%d", check_delay);
    unused = $value$plusargs("NO_BUBBLE=%d", no_bubble);
    unused = $value$plusargs("SEED=%d", seed);
    unused = $urandom(seed);
    fd_in  = $fopen(stim_name, "r");
    fd_out = $fopen(out_name, "w");
    if (fd_in == 0 || fd_out == 0) $fatal(1, "cannot open stimulus or log");
    for (int w = 0; w < `HDFE_GRP_WORDS; w++) act_grp[32*w+:32] = $urandom;
    act_grp[32*THRESH_WORD+:32] = `HDFE_DEF_CFR_THRESH;
    act_grp[32*CTRL_WORD+:32]   = `HDFE_DEF_CFR_CTRL;

    repeat (4) begin
      @(negedge clk);
      if (tready !== 1'b0) fail("tready high in reset");
    end
    hw_rst_n = 1'b1;
    rst_n    = 1'b1;

    forever begin
      @(negedge clk);

      // the edge that just passed
      if (will_take && take_in_reset) begin
        $fdisplay(fd_out, "D %0d %0d %02h %08h", epoch, taken, take_sb, take_data);
      end else if (will_take) begin
        if (taken < MAX_SAMPLES) begin
          in_data[taken] = take_data;
          in_sb[taken]   = take_sb;
        end
        if (take_sb !== expected_sb[taken]) begin
          fail($sformatf(
               "sample %0d entered with sideband %02h, expected %02h",
               taken,
               take_sb,
               expected_sb[taken]
               ));
        end
        $fdisplay(fd_out, "I %0d %0d %02h %08h", epoch, taken, take_sb, take_data);
        $fdisplay(fd_out, "O %0d %0d %02h %08h", epoch, taken, m_sb, m_data);
        if (taken + 1 >= LATENCY) begin
          if (m_sb !== in_sb[taken+1-LATENCY]) begin
            fail($sformatf(
                 "sideband of sample %0d is %02h, expected %02h",
                 taken + 1 - LATENCY,
                 m_sb,
                 in_sb[taken+1-LATENCY]
                 ));
          end
          if (check_delay != 0 && m_data !== in_data[taken+1-LATENCY]) begin
            fail($sformatf(
                 "sample %0d is %08h, expected %08h",
                 taken + 1 - LATENCY,
                 m_data,
                 in_data[taken+1-LATENCY]
                 ));
          end
        end else if (m_sb !== '0 || m_data !== '0) begin
          fail($sformatf("output %0d not zero during the fill", taken));
        end
        taken++;
      end
      if (will_accept) begin
        if (mark[`HDFE_SB_TOK] || mark[`HDFE_SB_FORCE]) begin
          last_token = accepted;
          if (commit_armed) begin
            act_grp[32*THRESH_WORD+:32] = next_thresh;
            act_grp[32*CTRL_WORD+:32]   = next_ctrl;
            commit_armed                = 1'b0;
          end
        end
        accepted++;
        have_sample = 1'b0;
      end
      if (will_bus) begin
        outstanding++;
        req_valid = 1'b0;
      end
      if (rsp_valid) begin
        $fdisplay(fd_out, "R %0d %032h", rsp_err, rsp_rdata);
        outstanding--;
        if (outstanding < 0) fail("response without a request");
      end

      // watchdog
      cycles++;
      if (will_take || will_accept || will_bus || rsp_valid || reset_cycles > 0) begin
        stuck_cycles = 0;
      end else begin
        stuck_cycles++;
      end
      if (stuck_cycles > STUCK_LIMIT || cycles > CYCLE_LIMIT) begin
        errors++;
        $display("ERROR %0t: watchdog after %0d cycles, %0d samples accepted, %0d taken", $time,
                 cycles, accepted, taken);
        $display("TB FAIL %0d errors", errors);
        $finish;
      end

      // path reset once the ingress has drained, or with its first cycle on
      // the advance that takes the last sample before it
      reset_take = 1'b0;
      if (reset_cycles > 0) begin
        reset_cycles--;
        if (reset_cycles == 0) begin
          rst_n = 1'b1;
          epoch++;
          taken      = 0;
          accepted   = 0;
          last_token = -1;
          force_next = 1'b1;
          kind       = 0;
        end
      end else if (reset_wait > 0 && !reset_on_take && accepted == taken && !ready_q) begin
        start_reset();
      end else begin
        read_ahead();
        if (reset_wait > 0 && reset_on_take && ready_q && accepted == taken + 1) start_reset();
      end

      // stream input
      // a beat once offered is held until it is taken
      tvalid = rst_n && have_sample &&
          ((tvalid && !will_accept) || $urandom_range(99) >= gap_percent);
      tdata = tvalid ? file_data : $urandom;
      tuser = tvalid ? file_sb[`HDFE_SB_SOS] : 1'($urandom_range(1));
      land_tok = tvalid && file_sb[`HDFE_SB_TOK];
      land_flip = tvalid && file_sb[`HDFE_SB_FLIP];
      slot_strobe = strobe_period > 0 && $urandom_range(strobe_period - 1) == 0;
      will_accept = tvalid && tready;
      #0.1;
      if (no_bubble != 0 && tvalid && !tready && rst_n && accepted > 0) begin
        fail("bubble in the input stream");
      end

      // marking expected for the sample accepted at the coming edge
      mark = '0;
      mark[`HDFE_SB_SOS] = tuser;
      mark[`HDFE_SB_SOT] = tuser && (strobe_pending || slot_strobe);
      mark[`HDFE_SB_TOK] = land_tok || force_next;
      mark[`HDFE_SB_FLIP] = land_flip || force_next;
      mark[`HDFE_SB_FORCE] = force_next;
      if (will_accept) begin
        expected_sb[accepted] = mark;
        if (mark_enter !== (mark[`HDFE_SB_TOK] | mark[`HDFE_SB_FLIP])) fail("mark_enter wrong");
        if (accept_sos !== tuser) fail("accept_sos wrong");
        force_next = 1'b0;
      end
      if (accept !== will_accept) fail("accept wrong");
      if (will_accept && tuser) begin
        strobe_pending = 1'b0;
      end else if (slot_strobe) begin
        strobe_pending = 1'b1;
      end

      // egress room and the advance
      room          = ($urandom_range(99) >= stall_percent) || reset_take;
      will_take     = ready_q && room;
      take_in_reset = !rst_n;
      take_data     = stage_data;
      take_sb       = stage_sb;
      stalls_before = stalls;
      gaps_before   = gaps;
      if (rst_n) begin
        if (ready_q && !room) stalls++;
        if (started && !ready_q) gaps++;
        if (will_accept) started = 1'b1;
      end

      // the commit engine view of the token
      tok_busy = rst_n && last_token >= 0 && taken < last_token + LATENCY + 1;

      // next bus request
      if (!req_valid && q_head != q_tail && $urandom_range(3) != 0) begin
        req_valid = 1'b1;
        req_write = q_write[q_head];
        req_addr  = q_addr[q_head];
        req_wen   = q_wen[q_head];
        req_wdata = q_wdata[q_head];
        q_head    = (q_head + 1) % QUEUE;
      end
      if (recheck) begin
        $fdisplay(fd_out, "P %0d %0d %0d %0d", taken, tok_busy,
                  act_grp[32*CTRL_WORD+`HDFE_CFR_BANK_BIT], rst_n);
      end
      recheck  = will_bus;
      will_bus = req_valid && req_ready;
      if (will_bus) begin
        $fdisplay(fd_out, "A %0d %0d %0d %02h %0h %0d %0d %0d", epoch, taken, req_write, req_addr,
                  req_wen, tok_busy, act_grp[32*CTRL_WORD+`HDFE_CFR_BANK_BIT], rst_n);
      end

      if (end_of_file && !have_sample && accepted == taken && !ready_q && bus_idle() && rst_n) begin
        idle_cycles++;
        if (idle_cycles > 4) begin
          if (stall_count != stalls_before[31:0]) begin
            fail($sformatf("stall count %0d, expected %0d", stall_count, stalls_before));
          end
          if (gap_count != gaps_before[31:0]) begin
            fail($sformatf("gap count %0d, expected %0d", gap_count, gaps_before));
          end
          $fdisplay(fd_out, "M %0d", miss_count);
          $fclose(fd_out);
          if (errors == 0)
            $display("TB PASS epochs %0d, stalls %0d, gaps %0d", epoch + 1, stalls, gaps);
          else $display("TB FAIL %0d errors", errors);
          $finish;
        end
      end
    end
  end

  // outputs hold while the path stalls
  logic [`HDFE_CPLX_W-1:0] held_data;
  logic [  `HDFE_SB_W-1:0] held_sb;
  logic                    held_adv;
  logic                    held_run = 1'b0;
  always @(posedge clk) begin
    held_data <= m_data;
    held_sb   <= m_sb;
    held_adv  <= adv;
    held_run  <= rst_n & hw_rst_n;
  end
  always @(negedge clk) begin
    if (held_run && !held_adv && (m_data !== held_data || m_sb !== held_sb)) begin
      fail("output changed without an advance");
    end
  end

endmodule
