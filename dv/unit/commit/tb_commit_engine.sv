`include "hdfe_defs.vh"

module tb_commit_engine;

  localparam int RANDOM_CYCLES = 60000;

  // stimulus
  logic        clk;
  logic        rst_n;
  logic        path_rst_n;
  logic [63:0] time_count;
  logic        req_valid;
  logic [ 1:0] req_mode;
  logic        req_flip;
  logic [63:0] req_tag;
  logic        req_cancel;
  logic        adapt_en_req;
  logic        eng_idle;
  logic        eng_flip_req;
  logic [31:0] eng_flip_epoch;
  logic        eng_flip_bank;
  logic        accept;
  logic        accept_sos;
  logic        exit_tok;
  logic        exit_flip;
  logic        lut_busy = 1'b0;

  // design outputs
  wire         eng_flip_done;
  wire         eng_flip_refused;
  wire         land_tok;
  wire         land_flip;
  wire         land_copy;
  wire         act_bank;
  wire         eng_owner;
  wire         sw_busy;
  wire         sw_flip_busy;
  wire  [31:0] epoch;
  wire  [31:0] commit_status;
  wire         ev_reject;
  wire         ev_landed;
  wire         ev_flipref;

  hdfe_commit_engine dut (
      .clk(clk),
      .rst_n(rst_n),
      .path_rst_n(path_rst_n),
      .time_count(time_count),
      .req_valid(req_valid),
      .req_mode(req_mode),
      .req_flip(req_flip),
      .req_tag(req_tag),
      .req_cancel(req_cancel),
      .adapt_en_req(adapt_en_req),
      .eng_idle(eng_idle),
      .eng_flip_req(eng_flip_req),
      .eng_flip_epoch(eng_flip_epoch),
      .eng_flip_bank(eng_flip_bank),
      .eng_flip_done(eng_flip_done),
      .eng_flip_refused(eng_flip_refused),
      .accept(accept),
      .accept_sos(accept_sos),
      .land_tok(land_tok),
      .land_flip(land_flip),
      .exit_tok(exit_tok),
      .exit_flip(exit_flip),
      .lut_busy(lut_busy),
      .land_copy(land_copy),
      .act_bank(act_bank),
      .eng_owner(eng_owner),
      .sw_busy(sw_busy),
      .sw_flip_busy(sw_flip_busy),
      .epoch(epoch),
      .commit_status(commit_status),
      .ev_reject(ev_reject),
      .ev_landed(ev_landed),
      .ev_flipref(ev_flipref)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // reference state
  bit        m_sw_pending;
  bit [ 1:0] m_mode;
  bit        m_flip;
  bit [63:0] m_tag;
  bit        m_tag_fresh;
  bit        m_lead_ok;
  bit        m_sw_flight;
  bit        m_flight_flip;
  bit        m_eng_pending;
  bit [31:0] m_eng_epoch;
  bit        m_eng_bank;
  bit        m_eng_flight;
  bit        m_owner;
  bit        m_bank;
  bit [31:0] m_epoch;
  bit        m_path_prev;
  bit [63:0] m_time_prev;

  // reference decisions of the current cycle
  bit        e_reject;
  bit        e_sw_land;
  bit        e_drop;
  bit        e_take;
  bit        e_eng_land;
  bit        e_eng_refuse;
  bit        e_eng_take;
  bit        e_eng_try;
  bit        e_release;
  bit        e_grab;
  bit        e_fall;

  // path model, one entry per accepted sample
  typedef struct packed {
    bit tok;
    bit flip;
    bit forced;
    bit sw;
    bit eng;
    int unsigned due;
  } sample_t;

  sample_t            path_queue         [$];
  bit                 path_force_pending;
  bit                 path_force_flight;
  int unsigned        forced_exit_cycle;
  bit                 pop_now;
  sample_t            pop_entry;
  int unsigned        path_latency;
  int unsigned        exit_stall_pct;

  int unsigned        cycle;
  int unsigned        errors;
  int unsigned        seed;
  int unsigned        count_landed;
  int unsigned        count_reject;
  int unsigned        count_flipref;
  int unsigned        count_done;
  int unsigned        count_forced_exit;
  logic        [63:0] last_land_time;
  int unsigned        last_land_cycle;
  int unsigned        total_landed;
  int unsigned        total_reject;
  int unsigned        total_eng_landed;
  int unsigned        total_eng_refused;
  int unsigned        total_cancelled;
  int unsigned        total_path_resets;
  int unsigned        trace_from;
  int unsigned        trace_to;

  // reference model

  function automatic bit [31:0] model_status();
    bit [31:0] status;
    status = 32'd0;
    status[`HDFE_CS_PENDING_BIT] = m_sw_pending;
    status[`HDFE_CS_FLIGHT_BIT] = m_sw_flight;
    status[`HDFE_CS_EPEND_BIT] = m_eng_pending;
    status[`HDFE_CS_EFLIGHT_BIT] = m_eng_flight;
    status[`HDFE_CS_BANK_BIT] = m_bank;
    status[`HDFE_CS_OWNER_BIT] = m_owner;
    status[`HDFE_CS_FLIPPEND_BIT] = (m_sw_pending && m_flip) || (m_sw_flight && m_flight_flip);
    if (m_sw_pending) status[`HDFE_CS_MODE_LSB+:2] = m_mode;
    return status;
  endfunction

  task automatic model_decide();
    bit step_ok;
    bit due;
    bit tag_due;
    bit flip_busy;
    bit eng_ok;

    e_fall = m_path_prev && !path_rst_n;
    step_ok = time_count == m_time_prev + 64'd1;
    flip_busy = (m_sw_pending && m_flip) || (m_sw_flight && m_flight_flip);

    // software slot
    // While the forced token is in flight nothing lands, a tag that comes due
    // is rejected and the other modes wait.
    tag_due = !m_tag_fresh && step_ok && time_count >= m_tag;
    e_reject = m_sw_pending && m_mode == `HDFE_MODE_TAG && !e_fall &&
        (!step_ok || (m_tag_fresh && !m_lead_ok) || (tag_due && path_force_flight));
    case (m_mode)
      `HDFE_MODE_TAG: due = tag_due;
      `HDFE_MODE_SYMBOL: due = accept_sos;
      `HDFE_MODE_SAMPLE: due = 1'b1;
      default: due = 1'b0;
    endcase
    e_sw_land = accept && path_rst_n && m_sw_pending && due && !e_reject && !path_force_flight;
    e_drop = req_cancel && m_sw_pending && !e_sw_land && !e_reject;
    e_take = req_valid && !m_sw_pending && !m_sw_flight && req_mode != 2'd3 && !(req_flip && m_owner);

    // engine slot
    e_release = m_owner && !adapt_en_req && !m_eng_flight;
    e_eng_try = accept && path_rst_n && m_eng_pending && !e_release;
    eng_ok = m_eng_epoch == m_epoch && m_eng_bank == m_bank && !e_sw_land && !path_force_flight;
    e_eng_land = e_eng_try && eng_ok;
    e_eng_take = eng_flip_req && m_owner && !e_release && !m_eng_pending && !m_eng_flight;
    e_eng_refuse = (e_eng_try && !eng_ok) || (m_eng_pending && (e_release || e_fall)) ||
        (eng_flip_req && !e_eng_take);

    e_grab = !m_owner && adapt_en_req && eng_idle && !flip_busy && !(e_take && req_flip);
  endtask

  task automatic model_update();
    bit sw_exit;
    bit eng_exit;
    sw_exit  = pop_now && pop_entry.sw;
    eng_exit = pop_now && pop_entry.eng;

    if (!rst_n) begin
      m_sw_pending = 0;
      m_mode = 0;
      m_flip = 0;
      m_tag_fresh = 0;
      m_sw_flight = 0;
      m_flight_flip = 0;
      m_eng_pending = 0;
      m_eng_flight = 0;
      m_owner = 0;
      m_bank = 0;
      m_epoch = 0;
      m_path_prev = 0;
      m_time_prev = time_count;
      return;
    end

    if (sw_exit) m_sw_flight = 0;
    if (eng_exit) m_eng_flight = 0;
    if ((e_sw_land && m_flip) || e_eng_land) m_bank = !m_bank;
    if (e_sw_land || e_eng_land || e_fall) m_epoch = m_epoch + 1;

    if (e_sw_land || e_reject || e_drop) m_sw_pending = 0;
    if (e_sw_land) begin
      m_sw_flight   = 1;
      m_flight_flip = m_flip;
    end
    if (e_eng_land) m_eng_flight = 1;
    if (e_eng_try || e_release) m_eng_pending = 0;
    if (e_fall) begin
      m_sw_pending  = 0;
      m_sw_flight   = 0;
      m_eng_pending = 0;
      m_eng_flight  = 0;
    end

    m_tag_fresh = 0;
    if (e_take) begin
      m_sw_pending = 1;
      m_mode = req_mode;
      m_flip = req_flip;
      m_tag = req_tag;
      m_tag_fresh = req_mode == `HDFE_MODE_TAG;
      m_lead_ok = {1'b0, req_tag} >= {1'b0, time_count} + 65'd`HDFE_TAG_LEAD;
    end
    if (e_eng_take) begin
      m_eng_pending = 1;
      m_eng_epoch = eng_flip_epoch;
      m_eng_bank = eng_flip_bank;
    end

    if (e_grab) m_owner = 1;
    else if (e_release) m_owner = 0;

    m_path_prev = path_rst_n;
    m_time_prev = time_count;
  endtask

  // path model
  task automatic path_drive();
    pop_now   = 0;
    exit_tok  = 0;
    exit_flip = 0;
    if (rst_n && path_rst_n && path_queue.size() > 0 && path_queue[0].due <= cycle &&
        (($urandom % 100) >= exit_stall_pct || path_queue.size() > 2 * path_latency)) begin
      pop_now   = 1;
      pop_entry = path_queue[0];
      exit_tok  = pop_entry.tok;
      exit_flip = pop_entry.flip;
    end
  endtask

  task automatic path_update();
    sample_t entry;
    if (pop_now) begin
      void'(path_queue.pop_front());
      if (pop_entry.forced) begin
        path_force_flight = 0;
        forced_exit_cycle = cycle;
        if (!pop_entry.sw && !pop_entry.eng) count_forced_exit++;
      end
    end
    if (!rst_n || !path_rst_n) begin
      path_queue.delete();
      path_force_pending = 1;
      path_force_flight  = 0;
    end else if (accept) begin
      entry.tok = e_sw_land || path_force_pending;
      entry.flip = (e_sw_land && m_flip) || e_eng_land || path_force_pending;
      entry.forced = path_force_pending;
      if (path_force_pending) path_force_flight = 1;
      entry.sw = e_sw_land;
      entry.eng = e_eng_land;
      entry.due = cycle + path_latency;
      path_force_pending = 0;
      path_queue.push_back(entry);
    end
  endtask

  // compare every output
  task automatic check(input string name, input logic [63:0] got, input logic [63:0] want);
    if (got !== want) begin
      errors++;
      if (errors <= 20)
        $display(
            "MISMATCH cycle %0d time %0d: %s got %h want %h", cycle, time_count, name, got, want
        );
    end
  endtask

  task automatic compare();
    check("land_tok", 64'(land_tok), 64'(e_sw_land));
    check("land_flip", 64'(land_flip), 64'((e_sw_land && m_flip) || e_eng_land));
    check("land_copy", 64'(land_copy), 64'(e_sw_land));
    check("act_bank", 64'(act_bank), 64'(m_bank));
    check("eng_owner", 64'(eng_owner), 64'(m_owner));
    check("sw_busy", 64'(sw_busy), 64'(m_sw_pending || m_sw_flight));
    check("sw_flip_busy", 64'(sw_flip_busy),
          64'((m_sw_pending && m_flip) || (m_sw_flight && m_flight_flip)));
    check("epoch", 64'(epoch), 64'(m_epoch));
    check("commit_status", 64'(commit_status), 64'(model_status()));
    check("ev_reject", 64'(ev_reject), 64'(e_reject));
    check("ev_landed", 64'(ev_landed), 64'(e_sw_land));
    check("ev_flipref", 64'(ev_flipref), 64'(e_eng_refuse));
    check("eng_flip_done", 64'(eng_flip_done), 64'(e_eng_land));
    check("eng_flip_refused", 64'(eng_flip_refused), 64'(e_eng_refuse));
  endtask

  // one clock with the inputs as set by the caller
  task automatic tick();
    path_drive();
    #1;
    model_decide();
    if (cycle >= trace_from && cycle < trace_to)
      $display(
          "%0d t=%0d rst=%b prst=%b acc=%b sos=%b req=%b/%0d/%b can=%b ereq=%b/%0d/%b adapt=%b idle=%b exit=%b%b st=%h ep=%0d | m: take=%b etake=%b eref=%b eland=%b rel=%b",
          cycle,
          time_count,
          rst_n,
          path_rst_n,
          accept,
          accept_sos,
          req_valid,
          req_mode,
          req_flip,
          req_cancel,
          eng_flip_req,
          eng_flip_epoch,
          eng_flip_bank,
          adapt_en_req,
          eng_idle,
          exit_tok,
          exit_flip,
          commit_status,
          epoch,
          e_take,
          e_eng_take,
          e_eng_refuse,
          e_eng_land,
          e_release
      );
    if (rst_n) begin
      compare();
      if (ev_landed) begin
        count_landed++;
        last_land_time  = time_count;
        last_land_cycle = cycle;
      end
      if (ev_reject) count_reject++;
      if (ev_flipref) count_flipref++;
      if (eng_flip_done) count_done++;
      total_landed += e_sw_land;
      total_reject += e_reject;
      total_eng_landed += e_eng_land;
      total_eng_refused += e_eng_refuse;
      total_cancelled += e_drop;
      total_path_resets += e_fall;
    end
    @(posedge clk);
    model_update();
    path_update();
    @(negedge clk);
    cycle++;
    time_count = time_count + 64'd1;
    req_valid = 0;
    req_cancel = 0;
    eng_flip_req = 0;
    accept = 0;
    accept_sos = 0;
  endtask

  task automatic run(input int n, input bit acc);
    repeat (n) begin
      accept = acc && path_rst_n;
      tick();
    end
  endtask

  task automatic clear_counts();
    count_landed = 0;
    count_reject = 0;
    count_flipref = 0;
    count_done = 0;
    count_forced_exit = 0;
    last_land_time = '1;
    last_land_cycle = 0;
  endtask

  task automatic hw_reset();
    rst_n = 0;
    path_rst_n = 0;
    adapt_en_req = 0;
    eng_idle = 1;
    repeat (3) tick();
    rst_n = 1;
    tick();
    path_rst_n = 1;
    run(2, 1);
    drain();
    clear_counts();
  endtask

  task automatic request(input bit [1:0] mode, input bit flip, input logic [63:0] tag);
    req_valid = 1;
    req_mode  = mode;
    req_flip  = flip;
    req_tag   = tag;
  endtask

  task automatic expect_true(input string what, input bit ok);
    if (!ok) begin
      errors++;
      $display("DIRECTED FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic drain();
    int guard;
    guard = 0;
    while ((m_sw_flight || m_eng_flight || path_queue.size() > 0) && guard < 400) begin
      tick();
      guard++;
    end
  endtask

  task automatic take_ownership();
    adapt_en_req = 1;
    eng_idle = 1;
    run(2, 0);
    expect_true("engine owns the banks", eng_owner === 1'b1);
  endtask

  // directed cases

  task automatic case_tag_lead();
    logic [63:0] tag;
    hw_reset();
    tag = time_count + `HDFE_TAG_LEAD;
    request(`HDFE_MODE_TAG, 0, tag);
    accept = 1;
    tick();
    run(8, 1);
    expect_true("tag at the lead lands", count_landed == 1 && count_reject == 0);
    expect_true("tag at the lead lands on its time", last_land_time == tag);
    drain();

    hw_reset();
    request(`HDFE_MODE_TAG, 0, time_count + `HDFE_TAG_LEAD - 1);
    accept = 1;
    tick();
    run(8, 1);
    expect_true("tag inside the lead rejected", count_reject == 1 && count_landed == 0);
    expect_true("nothing pending after reject", !sw_busy);

    hw_reset();
    request(`HDFE_MODE_TAG, 0, time_count - 64'd5);
    tick();
    run(8, 1);
    expect_true("past tag rejected", count_reject == 1 && count_landed == 0);

    // tag reached during a gap lands on the next accepted sample
    hw_reset();
    tag = time_count + 10;
    request(`HDFE_MODE_TAG, 0, tag);
    tick();
    run(15, 0);
    expect_true("no landing without samples", count_landed == 0 && sw_busy);
    run(1, 1);
    expect_true("late sample takes the tag", count_landed == 1 && last_land_time == tag + 6);
    drain();
  endtask

  task automatic case_time_jumps();
    int kind;
    for (kind = 0; kind < 4; kind++) begin
      hw_reset();
      request(`HDFE_MODE_TAG, 0, time_count + 30);
      tick();
      run(10, 1);
      case (kind)
        0: time_count = time_count + 7;
        1: time_count = time_count - 3;
        2: time_count = time_count - 1;
        default: time_count = time_count + 64'h0000_0001_0000_0000;
      endcase
      run(40, 1);
      expect_true($sformatf("jump kind %0d rejects", kind), count_reject == 1 && count_landed == 0);
    end

    // jump on the landing sample, the rejection wins
    hw_reset();
    request(`HDFE_MODE_TAG, 0, time_count + 12);
    tick();
    run(10, 1);
    time_count = time_count + 1;
    run(1, 1);
    expect_true("jump in landing cycle rejects", count_reject == 1 && count_landed == 0);

    // carry into the upper half while armed
    hw_reset();
    time_count = 64'h0000_0001_ffff_fff8;
    run(3, 1);
    clear_counts();
    request(`HDFE_MODE_TAG, 0, 64'h0000_0002_0000_0004);
    tick();
    run(20, 1);
    expect_true("tag across the carry lands",
                count_landed == 1 && last_land_time == 64'h0000_0002_0000_0004);
    drain();
  endtask

  task automatic case_busy();
    hw_reset();
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    run(3, 0);
    request(`HDFE_MODE_SYMBOL, 0, 0);
    tick();
    expect_true("second request ignored", commit_status[`HDFE_CS_MODE_LSB+:2] == `HDFE_MODE_SAMPLE);
    run(1, 1);
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    expect_true("busy while in flight", sw_busy && commit_status[`HDFE_CS_FLIGHT_BIT]);
    run(path_latency + 10, 1);
    drain();
    expect_true("one landing only", count_landed == 1);
    expect_true("idle after exit", !sw_busy);
  endtask

  task automatic case_cancel();
    hw_reset();
    request(`HDFE_MODE_SYMBOL, 0, 0);
    tick();
    run(4, 1);
    req_cancel = 1;
    tick();
    accept = 1;
    accept_sos = 1;
    tick();
    expect_true("cancel drops pending", count_landed == 0 && !sw_busy);

    hw_reset();
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    req_cancel = 1;
    accept = 1;
    tick();
    expect_true("cancel in landing cycle has no effect", count_landed == 1);
    req_cancel = 1;
    tick();
    expect_true("cancel in flight has no effect", sw_busy);
    drain();

    hw_reset();
    req_cancel = 1;
    tick();
    expect_true("cancel while idle has no effect", !sw_busy && count_reject == 0);
  endtask

  task automatic case_engine_flips();
    logic [31:0] old_epoch;
    logic        old_bank;

    // epoch changed by a software commit
    hw_reset();
    take_ownership();
    old_epoch = epoch;
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    run(1, 1);
    eng_flip_req   = 1;
    eng_flip_epoch = old_epoch;
    eng_flip_bank  = act_bank;
    tick();
    run(1, 1);
    expect_true("engine flip refused on epoch", count_flipref == 1 && count_done == 0);
    drain();

    // bank changed by an earlier engine flip
    hw_reset();
    take_ownership();
    old_bank = act_bank;
    eng_flip_req = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank = act_bank;
    tick();
    run(1, 1);
    expect_true("engine flip lands", count_done == 1 && act_bank != old_bank);
    drain();
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = old_bank;
    tick();
    run(1, 1);
    expect_true("engine flip refused on bank", count_flipref == 1 && count_done == 1);
    drain();

    // software commit on the same sample
    hw_reset();
    take_ownership();
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = act_bank;
    tick();
    run(1, 1);
    expect_true("software wins the sample", count_landed == 1 && count_flipref == 1);
    expect_true("bank kept", act_bank == 1'b0);
    drain();

    // software commit after an engine flip keeps the bank
    hw_reset();
    take_ownership();
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = act_bank;
    tick();
    run(1, 1);
    request(`HDFE_MODE_SAMPLE, 0, 0);
    tick();
    run(1, 1);
    expect_true("trim commit keeps the flipped bank", act_bank == 1'b1 && count_landed == 1);
    drain();

    // release with a pending flip
    hw_reset();
    take_ownership();
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = act_bank;
    tick();
    adapt_en_req = 0;
    run(2, 0);
    expect_true("pending flip dropped on release", count_flipref == 1 && !eng_owner);
  endtask

  task automatic case_owner_waits();
    int unsigned exit_cycle;
    hw_reset();
    request(`HDFE_MODE_SYMBOL, 1, 0);
    tick();
    adapt_en_req = 1;
    run(6, 1);
    expect_true("owner waits while flip pending", !eng_owner);
    accept = 1;
    accept_sos = 1;
    tick();
    expect_true("flip landed", count_landed == 1 && act_bank);
    exit_cycle = 0;
    while (sw_busy && exit_cycle < 200) begin
      expect_true("owner waits while flip in flight", !eng_owner);
      run(1, 1);
      exit_cycle++;
    end
    run(1, 1);
    expect_true("owner after exit", eng_owner);
    adapt_en_req = 0;
    run(2, 1);
    expect_true("owner back to software", !eng_owner);
  endtask

  task automatic case_path_reset();
    int phase;
    int guard;
    logic [31:0] epoch_start;
    for (phase = 0; phase < 9; phase++) begin
      hw_reset();
      if (phase >= 6) take_ownership();
      case (phase)
        0: begin
          request(`HDFE_MODE_TAG, 0, time_count + 40);
          tick();
          run(5, 1);
        end
        1: begin
          request(`HDFE_MODE_SYMBOL, 1, 0);
          tick();
          run(5, 1);
        end
        2: begin
          request(`HDFE_MODE_SAMPLE, 0, 0);
          tick();
        end
        3, 4: begin
          request(`HDFE_MODE_SAMPLE, phase == 4, 0);
          tick();
          run(phase == 3 ? 2 : path_latency - 1, 1);
        end
        5: begin
          request(`HDFE_MODE_SAMPLE, 0, 0);
          tick();
          run(path_latency + 8, 1);
        end
        6: begin
          eng_flip_req   = 1;
          eng_flip_epoch = epoch;
          eng_flip_bank  = act_bank;
          tick();
        end
        7: begin
          eng_flip_req   = 1;
          eng_flip_epoch = epoch;
          eng_flip_bank  = act_bank;
          tick();
          run(3, 1);
        end
        default: begin
          request(`HDFE_MODE_SAMPLE, 0, 0);
          tick();
          eng_flip_req   = 1;
          eng_flip_epoch = epoch;
          eng_flip_bank  = act_bank;
          tick();
          run(1, 0);
        end
      endcase
      epoch_start = epoch;
      path_rst_n  = 0;
      run(4, 0);
      expect_true($sformatf("phase %0d cleared", phase),
                  !sw_busy && commit_status[3:2] == 2'b00 && epoch == epoch_start + 1);
      path_rst_n = 1;
      run(1, 1);

      // a commit right after release, behind the forced token
      request(`HDFE_MODE_SAMPLE, 0, 0);
      tick();
      run(3, 1);
      expect_true($sformatf("phase %0d commit after release", phase), sw_busy);
      guard = 0;
      while (m_sw_pending && guard < 200) begin
        run(1, 1);
        guard++;
      end
      expect_true($sformatf("phase %0d commit lands behind the forced token", phase),
                  !commit_status[`HDFE_CS_PENDING_BIT] && !path_force_flight);
      drain();
      expect_true($sformatf("phase %0d drained", phase), !sw_busy);
    end

    // a commit landing on the forced sample
    hw_reset();
    path_rst_n = 0;
    run(3, 0);
    request(`HDFE_MODE_SAMPLE, 1, 0);
    tick();
    path_rst_n = 1;
    run(1, 0);
    run(1, 1);
    expect_true("landing on the forced sample", count_landed == 1);
    drain();
    expect_true("forced landing exits", !sw_busy);
  endtask

  // path reset and release, leaving the forced sample accepted and in flight
  task automatic forced_start(input bit engine);
    hw_reset();
    if (engine) take_ownership();
    path_rst_n = 0;
    run(3, 0);
    path_rst_n = 1;
    run(1, 1);
    clear_counts();
  endtask

  task automatic run_out_forced(input bit acc, input bit sos);
    int guard;
    guard = 0;
    while (path_force_flight && guard < 400) begin
      accept = acc && path_rst_n;
      accept_sos = sos;
      tick();
      guard++;
    end
  endtask

  task automatic case_forced_flight();
    int unsigned        saved_latency;
    logic        [63:0] tag;
    logic               old_bank;

    // A fixed long path keeps the requests below inside the forced flight.
    saved_latency = path_latency;
    path_latency  = 16;

    // tag due in the flight, with and without samples
    forced_start(0);
    request(`HDFE_MODE_TAG, 0, time_count + `HDFE_TAG_LEAD);
    accept = 1;
    tick();
    run(8, 1);
    expect_true("tag inside the forced flight", path_force_flight);
    expect_true("tag due in the forced flight rejected",
                count_reject == 1 && count_landed == 0 && !sw_busy);
    drain();

    forced_start(0);
    request(`HDFE_MODE_TAG, 0, time_count + 6);
    tick();
    run(8, 0);
    expect_true("tag due in a gap of the forced flight rejected",
                path_force_flight && count_reject == 1 && !sw_busy);
    drain();

    // sample mode waits for the forced exit and skips the gap after it
    forced_start(0);
    request(`HDFE_MODE_SAMPLE, 0, 0);
    accept = 1;
    tick();
    run_out_forced(1, 0);
    expect_true("sample commit held through the forced flight", count_landed == 0 && sw_busy);
    run(1, 0);
    run(1, 1);
    expect_true("sample commit lands after the forced exit",
                count_landed == 1 && last_land_cycle == forced_exit_cycle + 2);
    drain();

    // symbol mode ignores symbol starts in the flight
    forced_start(0);
    request(`HDFE_MODE_SYMBOL, 0, 0);
    tick();
    run_out_forced(1, 1);
    expect_true("symbol commit held through the forced flight", count_landed == 0 && sw_busy);
    run(2, 1);
    accept = 1;
    accept_sos = 1;
    tick();
    expect_true("symbol commit lands on the next symbol start",
                count_landed == 1 && last_land_cycle == forced_exit_cycle + 3);
    drain();

    // engine flip on a sample in the flight is refused
    forced_start(1);
    old_bank = act_bank;
    eng_flip_req = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank = act_bank;
    tick();
    run(1, 1);
    expect_true("engine flip in the forced flight refused",
                path_force_flight && count_flipref == 1 && count_done == 0 && act_bank == old_bank);
    drain();

    // engine flip pending across the flight without samples lands after it
    forced_start(1);
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = act_bank;
    tick();
    run_out_forced(0, 0);
    run(1, 1);
    expect_true("engine flip lands after the forced exit", count_done == 1 && count_flipref == 0);
    drain();

    // tag and engine flip on the forced sample itself
    hw_reset();
    path_rst_n = 0;
    run(3, 0);
    tag = time_count + `HDFE_TAG_LEAD;
    request(`HDFE_MODE_TAG, 0, tag);
    tick();
    run(6, 0);
    path_rst_n = 1;
    run(1, 0);
    run(1, 1);
    expect_true("tag lands on the forced sample", count_landed == 1 && count_reject == 0);
    drain();
    expect_true("tag on the forced sample exits", !sw_busy);

    hw_reset();
    take_ownership();
    path_rst_n = 0;
    run(3, 0);
    eng_flip_req   = 1;
    eng_flip_epoch = epoch;
    eng_flip_bank  = act_bank;
    tick();
    path_rst_n = 1;
    run(1, 0);
    run(1, 1);
    expect_true("engine flip lands on the forced sample", count_done == 1 && count_flipref == 0);
    drain();
    expect_true("engine flip on the forced sample exits", !commit_status[`HDFE_CS_EFLIGHT_BIT]);

    path_latency = saved_latency;
  endtask

  // random traffic

  task automatic random_run(input int n);
    int unsigned accept_pct;
    int          hold_reset;
    int          quiet;
    int unsigned roll;
    accept_pct = 60 + $urandom % 41;
    hold_reset = 0;
    quiet = 0;
    repeat (n) begin
      // path reset
      if (hold_reset > 0) begin
        hold_reset--;
        if (hold_reset == 0) path_rst_n = 1;
      end else if ($urandom % 600 == 0) begin
        path_rst_n = 0;
        hold_reset = 1 + $urandom % 10;
      end

      // samples
      accept = path_rst_n && ($urandom % 100) < accept_pct;
      accept_sos = ($urandom % 8) == 0;

      // time count steps
      roll = $urandom % 500;
      if (roll == 0) time_count = time_count + 64'd1 + 64'($urandom % 50);
      else if (roll == 1) time_count = time_count - 64'd1 - 64'($urandom % 50);
      else if (roll == 2) time_count = time_count - 64'd1;

      // software requests spaced like APB writes
      if (quiet > 0) quiet--;
      else if ($urandom % 12 == 0) begin
        quiet = 2;
        if ($urandom % 4 == 0) req_cancel = 1;
        else if (!m_sw_pending && !m_sw_flight) begin
          req_valid = 1;
          req_mode  = 2'($urandom % 3);
          req_flip  = !m_owner && ($urandom % 2 == 1);
          case ($urandom % 5)
            0: req_tag = time_count + 64'd4;
            1: req_tag = time_count + 64'd3;
            2: req_tag = time_count - 64'($urandom % 8);
            default: req_tag = time_count + 64'd5 + 64'($urandom % 60);
          endcase
        end
      end

      // engine traffic
      if ($urandom % 300 == 0) adapt_en_req = !adapt_en_req;
      eng_idle = ($urandom % 10) != 0;
      if ($urandom % 20 == 0) begin
        eng_flip_req   = 1;
        eng_flip_epoch = ($urandom % 6 == 0) ? m_epoch - 1 : m_epoch;
        eng_flip_bank  = ($urandom % 6 == 0) ? !m_bank : m_bank;
      end

      tick();
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace_from=%d", trace_from)) trace_from = 0;
    if (!$value$plusargs("trace_to=%d", trace_to)) trace_to = 0;
    void'($urandom(seed));
    path_latency = 3 + $urandom % 24;
    exit_stall_pct = $urandom % 30;
    errors = 0;
    cycle = 0;
    time_count = {$urandom, $urandom} >> ($urandom % 40);
    rst_n = 0;
    path_rst_n = 0;
    req_valid = 0;
    req_mode = 0;
    req_flip = 0;
    req_tag = 0;
    req_cancel = 0;
    adapt_en_req = 0;
    eng_idle = 1;
    eng_flip_req = 0;
    eng_flip_epoch = 0;
    eng_flip_bank = 0;
    accept = 0;
    accept_sos = 0;
    exit_tok = 0;
    exit_flip = 0;
    path_force_pending = 1;
    path_force_flight = 0;
    forced_exit_cycle = 0;
    @(negedge clk);

    case_tag_lead();
    case_time_jumps();
    case_busy();
    case_cancel();
    case_engine_flips();
    case_owner_waits();
    case_path_reset();
    case_forced_flight();
    $display("directed cases done, %0d errors", errors);

    hw_reset();
    random_run(RANDOM_CYCLES);
    hw_reset();
    random_run(RANDOM_CYCLES);

    $display("landed %0d rejected %0d cancelled %0d engine landed %0d refused %0d path resets %0d",
             total_landed, total_reject, total_cancelled, total_eng_landed, total_eng_refused,
             total_path_resets);
    if (errors == 0) $display("TEST PASSED seed %0d latency %0d", seed, path_latency);
    else $display("TEST FAILED seed %0d with %0d errors", seed, errors);
    $finish;
  end

endmodule
