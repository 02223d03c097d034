module tb_axi_window;

  parameter int NUM_ANT = 2;
  parameter int NUM_LUT = 8;
  parameter int ID_W = 4;

  localparam int NUM_TGT = 2 * NUM_ANT + 1;
  localparam int TGT_WORDS = 16384;
  localparam int CAP_WORDS = 12288;
  localparam int PULSE_WORDS = 256;
  localparam int LUT_WORDS = 512;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [1:0] DECERR = 2'b11;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [23:0]     addr;
    logic [7:0]      len;
    logic [2:0]      size;
    logic [1:0]      burst;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    logic [15:0]  strb;
    logic         last;
  } wbeat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    int              lo;
    int              hi;
  } bexp_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    logic            last;
    logic [127:0]    data;
  } rexp_t;

  typedef struct {
    int lo;
    int hi;
  } range_t;

  typedef struct {
    longint       due;
    logic [127:0] data;
    logic         err;
  } tresp_t;

  // clock and reset
  logic clk;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int reset_left = 4;
  int reset_seen_seq = 0;
  int reset_req_seq = 0;
  int reset_req_len = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (reset_req_seq != reset_seen_seq) begin
      reset_seen_seq <= reset_req_seq;
      reset_left <= reset_req_len - 1;
      rst_n <= 1'b0;
    end else if (reset_left > 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // true when the cycle after this edge is in reset
  function automatic bit reset_next();
    return reset_req_seq != reset_seen_seq || reset_left > 0;
  endfunction

  // dut
  logic [ID_W-1:0] awid;
  logic [23:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  wire awready;
  logic [127:0] wdata;
  logic [15:0] wstrb;
  logic wlast;
  logic wvalid;
  wire wready;
  wire [ID_W-1:0] bid;
  wire [1:0] bresp;
  wire bvalid;
  logic bready;
  logic [ID_W-1:0] arid;
  logic [23:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  wire arready;
  wire [ID_W-1:0] rid;
  wire [127:0] rdata;
  wire [1:0] rresp;
  wire rlast;
  wire rvalid;
  logic rready;
  wire [NUM_TGT-1:0] tgt_req_valid;
  logic [NUM_TGT-1:0] tgt_req_ready;
  wire [NUM_TGT-1:0] tgt_req_write;
  wire [14*NUM_TGT-1:0] tgt_req_addr;
  wire [128*NUM_TGT-1:0] tgt_req_wdata;
  wire [4*NUM_TGT-1:0] tgt_req_wen;
  logic [NUM_TGT-1:0] tgt_rsp_valid;
  logic [128*NUM_TGT-1:0] tgt_rsp_rdata;
  logic [NUM_TGT-1:0] tgt_rsp_err;

  hdfe_axi_window #(
      .NUM_ANT(NUM_ANT),
      .NUM_LUT(NUM_LUT),
      .ID_W   (ID_W)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (awid),
      .s_axi_awaddr   (awaddr),
      .s_axi_awlen    (awlen),
      .s_axi_awsize   (awsize),
      .s_axi_awburst  (awburst),
      .s_axi_awvalid  (awvalid),
      .s_axi_awready  (awready),
      .s_axi_wdata    (wdata),
      .s_axi_wstrb    (wstrb),
      .s_axi_wlast    (wlast),
      .s_axi_wvalid   (wvalid),
      .s_axi_wready   (wready),
      .s_axi_bid      (bid),
      .s_axi_bresp    (bresp),
      .s_axi_bvalid   (bvalid),
      .s_axi_bready   (bready),
      .s_axi_arid     (arid),
      .s_axi_araddr   (araddr),
      .s_axi_arlen    (arlen),
      .s_axi_arsize   (arsize),
      .s_axi_arburst  (arburst),
      .s_axi_arvalid  (arvalid),
      .s_axi_arready  (arready),
      .s_axi_rid      (rid),
      .s_axi_rdata    (rdata),
      .s_axi_rresp    (rresp),
      .s_axi_rlast    (rlast),
      .s_axi_rvalid   (rvalid),
      .s_axi_rready   (rready),
      .m_tgt_req_valid(tgt_req_valid),
      .m_tgt_req_ready(tgt_req_ready),
      .m_tgt_req_write(tgt_req_write),
      .m_tgt_req_addr (tgt_req_addr),
      .m_tgt_req_wdata(tgt_req_wdata),
      .m_tgt_req_wen  (tgt_req_wen),
      .m_tgt_rsp_valid(tgt_rsp_valid),
      .m_tgt_rsp_rdata(tgt_rsp_rdata),
      .m_tgt_rsp_err  (tgt_rsp_err)
  );

  // test settings, written by the sequence on the falling edge
  int wr_budget = 0;
  int rd_budget = 0;
  int valid_pct = 100;
  int bready_pct = 100;
  int rready_pct = 100;
  int tgt_ready_pct = 100;
  int tgt_lat_min = 1;
  int tgt_lat_max = 1;
  int long_only = 0;
  int tgt_pick = -1;
  int err_mix = 1;

  // scoreboard state
  int errors = 0;
  logic [127:0] tgt_mem[NUM_TGT][TGT_WORDS];
  logic [127:0] exp_mem[NUM_TGT][TGT_WORDS];
  int acc_count[NUM_TGT];
  int exp_acc_count[NUM_TGT];
  int acc_reads[NUM_TGT];
  int acc_writes[NUM_TGT];
  int resp_seen[4];
  int b_seen = 0;
  int r_seen = 0;
  longint r_log[$];
  longint w_log[$];
  burst_t wr_directed_q[$];
  burst_t rd_directed_q[$];

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // address map as specified, independent of the rtl decoder
  function automatic void decode(input logic [23:0] addr, output int tgt, output int word);
    int a;
    int off;
    int k;
    tgt  = -1;
    word = 0;
    if (addr < 24'h030000) begin
      tgt  = 0;
      word = int'(addr) / 16;
    end else if (int'(addr) >= 'h100000 && int'(addr) < 'h100000 + NUM_ANT * 'h1000) begin
      a    = (int'(addr) - 'h100000) / 'h1000;
      off  = (int'(addr) - 'h100000) % 'h1000;
      tgt  = 1 + a;
      word = 64 * (2 * (off / 'h800) + (off % 'h800) / 'h400) + ((off % 'h400) / 4) / 4;
    end else if (int'(addr) >= 'h200000 && int'(addr) < 'h200000 + NUM_ANT * 'h2000) begin
      a   = (int'(addr) - 'h200000) / 'h2000;
      off = (int'(addr) - 'h200000) % 'h2000;
      k   = (off % 'h1000) / 'h100;
      if (k < NUM_LUT) begin
        tgt  = 1 + NUM_ANT + a;
        word = 256 * (off / 'h1000) + 16 * k + ((off % 'h100) / 4) / 4;
      end
    end
  endfunction

  function automatic int tgt_words(input int tgt);
    if (tgt == 0) return CAP_WORDS;
    if (tgt <= NUM_ANT) return PULSE_WORDS;
    return LUT_WORDS;
  endfunction

  function automatic logic [23:0] encode(input int tgt, input int word);
    if (tgt == 0) return 24'(word * 16);
    if (tgt <= NUM_ANT) return 24'('h100000 + (tgt - 1) * 'h1000 + word * 16);
    return 24'('h200000 + (tgt - 1 - NUM_ANT) * 'h2000 + word * 16);
  endfunction

  // the target models refuse a fixed scatter of words
  function automatic bit refuses(input int tgt, input int word, input bit write);
    return ((word * 7 + tgt * 5 + (write ? 3 : 0)) % 29) == 0;
  endfunction

  function automatic bit word_mapped(input int tgt, input int word);
    if (tgt == 0) return word < CAP_WORDS;
    if (tgt <= NUM_ANT) return word < PULSE_WORDS;
    return word < LUT_WORDS && (word % 256) / 16 < NUM_LUT;
  endfunction

  function automatic logic [23:0] hole_addr();
    int a;
    case ($urandom_range(
        5
    ))
      0: return 24'('h030000 + $urandom_range('h0cfff0));
      1: begin
        a = NUM_ANT + $urandom_range(255 - NUM_ANT);
        return 24'('h100000 + a * 'h1000 + $urandom_range('hfff));
      end
      2: begin
        a = NUM_ANT + $urandom_range(255 - NUM_ANT);
        return 24'('h200000 + a * 'h2000 + $urandom_range('h1fff));
      end
      3: begin
        if (NUM_LUT == 16) return 24'h0ffff0;
        a = $urandom_range(NUM_ANT - 1);
        return 24'('h200000 + a * 'h2000 + $urandom_range(
            1
        ) * 'h1000 + (NUM_LUT + $urandom_range(
            15 - NUM_LUT
        )) * 'h100 + $urandom_range(
            'hff
        ));
      end
      4: return 24'('h400000 + $urandom_range('hbffff0));
      default: begin
        case ($urandom_range(
            3
        ))
          0: return 24'h030000;
          1: return 24'('h100000 + NUM_ANT * 'h1000);
          2: return 24'('h200000 + NUM_ANT * 'h2000);
          default: return NUM_LUT == 16 ? 24'h3ffff0 : 24'('h200000 + NUM_LUT * 'h100);
        endcase
      end
    endcase
  endfunction

  function automatic burst_t pick_burst();
    burst_t b;
    int kind;
    int tgt;
    int want;
    int room;
    int pick;
    b.id = ID_W'($urandom);
    b.size = 3'd4;
    b.burst = 2'b01;
    kind = err_mix != 0 ? $urandom_range(99) : 0;
    tgt = tgt_pick >= 0 ? tgt_pick : $urandom_range(NUM_TGT - 1);
    if (kind < 65) begin
      b.addr = encode(tgt, $urandom_range(tgt_words(tgt) - 1));
    end else if (kind < 82) begin
      b.addr = hole_addr();
    end else if (kind < 90) begin
      b.addr = 24'($urandom);
    end else begin
      b.addr = encode(tgt, $urandom_range(tgt_words(tgt) - 1));
      if ($urandom_range(1) != 0) begin
        b.size = 3'($urandom_range(6));
        if (b.size == 3'd4) b.size = 3'd7;
      end else begin
        b.burst = 2'($urandom_range(2));
        if (b.burst == 2'b01) b.burst = 2'b11;
      end
    end
    b.addr[3:0] = 4'h0;
    room = (4096 - int'(b.addr[11:0])) / 16;
    pick = $urandom_range(99);
    if (long_only != 0) want = 256;
    else if (pick < 60) want = 1 + $urandom_range(7);
    else if (pick < 90) want = 9 + $urandom_range(23);
    else want = 33 + $urandom_range(223);
    if (want > room) want = room;
    b.len = 8'(want - 1);
    return b;
  endfunction

  function automatic logic [15:0] pick_strobe();
    int pick;
    logic [15:0] strb;
    logic [3:0] wen;
    pick = err_mix != 0 ? $urandom_range(99) : 0;
    if (pick < 72) return 16'hffff;
    if (pick < 86) begin
      wen = 4'($urandom);
      for (int w = 0; w < 4; w++) strb[4*w+:4] = {4{wen[w]}};
      return strb;
    end
    strb = 16'($urandom);
    strb[4*$urandom_range(3)+:4] = 4'(1 + $urandom_range(13));
    return strb;
  endfunction

  function automatic bit bad_burst(input burst_t b);
    return b.size != 3'd4 || b.burst != 2'b01;
  endfunction

  function automatic bit overlaps(input int lo, input int hi, input int other_lo,
                                  input int other_hi);
    return lo < other_hi && other_lo < hi;
  endfunction

  // expected outcome of one write beat, applied to the expected memory
  function automatic logic [1:0] expect_write(input bit bad, input logic [23:0] addr,
                                              input logic [15:0] strb, input logic [127:0] data);
    int tgt;
    int word;
    bit partial;
    logic [3:0] wen;
    if (bad) return SLVERR;
    decode(addr, tgt, word);
    if (tgt < 0) return DECERR;
    partial = 1'b0;
    for (int w = 0; w < 4; w++) begin
      wen[w] = strb[4*w+:4] == 4'hf;
      if (strb[4*w+:4] != 4'h0 && strb[4*w+:4] != 4'hf) partial = 1'b1;
    end
    if (partial) return SLVERR;
    exp_acc_count[tgt]++;
    if (refuses(tgt, word, 1'b1)) return SLVERR;
    for (int w = 0; w < 4; w++) begin
      if (wen[w]) exp_mem[tgt][word][32*w+:32] = data[32*w+:32];
    end
    return OKAY;
  endfunction

  function automatic rexp_t expect_read(input bit bad, input logic [23:0] addr);
    rexp_t e;
    int tgt;
    int word;
    e.data = '0;
    e.resp = OKAY;
    if (bad) begin
      e.resp = SLVERR;
      return e;
    end
    decode(addr, tgt, word);
    if (tgt < 0) begin
      e.resp = DECERR;
      return e;
    end
    exp_acc_count[tgt]++;
    if (refuses(tgt, word, 1'b0)) e.resp = SLVERR;
    else e.data = exp_mem[tgt][word];
    return e;
  endfunction

  // write master
  burst_t aw_q[$];
  wbeat_t w_q[$];
  bexp_t b_q[$];
  range_t rlock_q[$];

  function automatic bit gen_write(input burst_t b);
    int lo;
    int hi;
    bit bad;
    logic [1:0] worst;
    logic [1:0] resp;
    wbeat_t beat;
    lo  = int'(b.addr);
    hi  = lo + 16 * (int'(b.len) + 1);
    bad = bad_burst(b);
    foreach (rlock_q[i]) if (overlaps(lo, hi, rlock_q[i].lo, rlock_q[i].hi)) return 1'b0;
    worst = OKAY;
    for (int i = 0; i <= int'(b.len); i++) begin
      beat.data = {$urandom, $urandom, $urandom, $urandom};
      beat.strb = pick_strobe();
      beat.last = i == int'(b.len);
      resp = expect_write(bad, 24'(lo + 16 * i), beat.strb, beat.data);
      if (resp > worst) worst = resp;
      w_q.push_back(beat);
    end
    aw_q.push_back(b);
    b_q.push_back('{b.id, worst, lo, hi});
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit next_reset;
    bit first;
    bexp_t e;
    burst_t b;
    next_reset = reset_next();
    first = !rst_n && !next_reset;

    if (rst_n && wvalid && wready) begin
      void'(w_q.pop_front());
      w_log.push_back(cycle);
    end
    if (rst_n && awvalid && awready) void'(aw_q.pop_front());
    if (rst_n && bvalid && bready) begin
      if (b_q.size() == 0) begin
        fail("write response with no burst open");
      end else begin
        e = b_q.pop_front();
        if (bid !== e.id) fail($sformatf("bid %0h expected %0h", bid, e.id));
        if (bresp !== e.resp) fail($sformatf("bresp %0d expected %0d", bresp, e.resp));
        b_seen++;
      end
    end

    if (next_reset) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      bready  <= 1'b0;
    end else begin
      if (wr_directed_q.size() > 0 && b_q.size() < 12) begin
        if (gen_write(wr_directed_q[0])) void'(wr_directed_q.pop_front());
      end else if (wr_budget > 0 && b_q.size() < 12 && (first || $urandom_range(99) < 40)) begin
        b = pick_burst();
        if (gen_write(b)) wr_budget--;
      end

      if (!(awvalid && !awready && rst_n)) begin
        if (aw_q.size() > 0 && (first || $urandom_range(99) < valid_pct)) begin
          awid    <= aw_q[0].id;
          awaddr  <= aw_q[0].addr;
          awlen   <= aw_q[0].len;
          awsize  <= aw_q[0].size;
          awburst <= aw_q[0].burst;
          awvalid <= 1'b1;
        end else begin
          awvalid <= 1'b0;
          awaddr  <= 24'($urandom);
        end
      end

      if (!(wvalid && !wready && rst_n)) begin
        if (w_q.size() > 0 && (first || $urandom_range(99) < valid_pct)) begin
          wdata  <= w_q[0].data;
          wstrb  <= w_q[0].strb;
          wlast  <= w_q[0].last;
          wvalid <= 1'b1;
        end else begin
          wvalid <= 1'b0;
          wdata  <= {$urandom, $urandom, $urandom, $urandom};
        end
      end

      bready <= $urandom_range(99) < bready_pct;
    end
  end

  // read master
  burst_t ar_q[$];
  rexp_t  r_q [$];

  function automatic bit gen_read(input burst_t b);
    int lo;
    int hi;
    bit bad;
    rexp_t e;
    lo  = int'(b.addr);
    hi  = lo + 16 * (int'(b.len) + 1);
    bad = bad_burst(b);
    foreach (b_q[i]) if (overlaps(lo, hi, b_q[i].lo, b_q[i].hi)) return 1'b0;
    for (int i = 0; i <= int'(b.len); i++) begin
      e = expect_read(bad, 24'(lo + 16 * i));
      e.id = b.id;
      e.last = i == int'(b.len);
      r_q.push_back(e);
    end
    ar_q.push_back(b);
    rlock_q.push_back('{lo, hi});
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    bit next_reset;
    bit first;
    rexp_t e;
    burst_t b;
    next_reset = reset_next();
    first = !rst_n && !next_reset;

    if (rst_n && arvalid && arready) void'(ar_q.pop_front());
    if (rst_n && rvalid && rready) begin
      r_log.push_back(cycle);
      if (r_q.size() == 0) begin
        fail("read data with no burst open");
      end else begin
        e = r_q.pop_front();
        if (rid !== e.id) fail($sformatf("rid %0h expected %0h", rid, e.id));
        if (rresp !== e.resp) fail($sformatf("rresp %0d expected %0d", rresp, e.resp));
        if (rlast !== e.last) fail($sformatf("rlast %0d expected %0d", rlast, e.last));
        if (e.resp == OKAY && rdata !== e.data) begin
          fail($sformatf("rdata %032h expected %032h", rdata, e.data));
        end
        resp_seen[e.resp]++;
        r_seen++;
        if (e.last) void'(rlock_q.pop_front());
      end
    end

    if (next_reset) begin
      ar_q.delete();
      r_q.delete();
      rlock_q.delete();
      arvalid <= 1'b0;
      rready  <= 1'b0;
    end else begin
      if (rd_directed_q.size() > 0 && r_q.size() < 512) begin
        if (gen_read(rd_directed_q[0])) void'(rd_directed_q.pop_front());
      end else if (rd_budget > 0 && ar_q.size() < 8 && (first || $urandom_range(99) < 40)) begin
        b = pick_burst();
        if (gen_read(b)) rd_budget--;
      end

      if (!(arvalid && !arready && rst_n)) begin
        if (ar_q.size() > 0 && (first || $urandom_range(99) < valid_pct)) begin
          arid    <= ar_q[0].id;
          araddr  <= ar_q[0].addr;
          arlen   <= ar_q[0].len;
          arsize  <= ar_q[0].size;
          arburst <= ar_q[0].burst;
          arvalid <= 1'b1;
        end else begin
          arvalid <= 1'b0;
          araddr  <= 24'($urandom);
        end
      end

      rready <= $urandom_range(99) < rready_pct;
    end
  end

  // target models, array backed, in-order responses after a random latency
  tresp_t tq[NUM_TGT][$];
  longint last_due[NUM_TGT];

  always @(posedge clk) begin
    bit next_reset;
    int word;
    tresp_t r;
    logic [3:0] wen;
    next_reset = reset_next();

    for (int t = 0; t < NUM_TGT; t++) begin
      if (rst_n && tgt_req_valid[t] && tgt_req_ready[t]) begin
        word = int'(tgt_req_addr[14*t+:14]);
        acc_count[t]++;
        if (!word_mapped(t, word)) begin
          fail($sformatf("target %0d reached at unmapped word %0d", t, word));
        end
        r.err  = refuses(t, word, tgt_req_write[t]);
        r.data = tgt_mem[t][word];
        if (tgt_req_write[t]) begin
          acc_writes[t]++;
          wen = tgt_req_wen[4*t+:4];
          if (!r.err) begin
            for (int w = 0; w < 4; w++) begin
              if (wen[w]) tgt_mem[t][word][32*w+:32] = tgt_req_wdata[128*t+32*w+:32];
            end
          end
        end else begin
          acc_reads[t]++;
        end
        r.due = cycle + longint'(tgt_lat_min) + longint'($urandom_range(tgt_lat_max - tgt_lat_min));
        if (r.due <= last_due[t]) r.due = last_due[t] + 1;
        last_due[t] = r.due;
        tq[t].push_back(r);
      end
    end

    if (next_reset) begin
      for (int t = 0; t < NUM_TGT; t++) begin
        tq[t].delete();
        exp_acc_count[t] = acc_count[t];
      end
      exp_mem = tgt_mem;
      tgt_rsp_valid <= '0;
    end else begin
      for (int t = 0; t < NUM_TGT; t++) begin
        if (tq[t].size() > 0 && tq[t][0].due == cycle + 1) begin
          r = tq[t].pop_front();
          tgt_rsp_valid[t] <= 1'b1;
          tgt_rsp_rdata[128*t+:128] <= r.data;
          tgt_rsp_err[t] <= r.err;
        end else begin
          tgt_rsp_valid[t] <= 1'b0;
          tgt_rsp_rdata[128*t+:128] <= {$urandom, $urandom, $urandom, $urandom};
          tgt_rsp_err[t] <= 1'($urandom);
        end
      end
    end

    for (int t = 0; t < NUM_TGT; t++) begin
      tgt_req_ready[t] <= $urandom_range(99) < tgt_ready_pct;
    end
  end

  // nothing may be taken or presented in reset
  always @(posedge clk) begin
    if (!rst_n && (awready || wready || arready || bvalid || rvalid || |tgt_req_valid)) begin
      fail("handshake signal active in reset");
    end
  end

  // an engine that loses the port is served there before the other engine again
  int owed = -1;
  logic [NUM_TGT-1:0] owed_port;
  int clash_rd = 0;
  int clash_wr = 0;

  always @(posedge clk) begin
    bit rd_served;
    bit wr_served;
    rd_served = dut.u_arb.rd_accept;
    wr_served = dut.u_arb.wr_accept;
    if (!rst_n) begin
      owed = -1;
    end else begin
      if (owed == 0 && rd_served && dut.u_arb.s_rd_req_target == owed_port) owed = -1;
      if (owed == 1 && wr_served && dut.u_arb.s_wr_req_target == owed_port) owed = -1;
      if (owed == 0 && wr_served && dut.u_arb.s_wr_req_target == owed_port) begin
        fail("write engine served twice while the read engine waited on its port");
      end
      if (owed == 1 && rd_served && dut.u_arb.s_rd_req_target == owed_port) begin
        fail("read engine served twice while the write engine waited on its port");
      end
      if (dut.u_arb.clash && rd_served) begin
        owed = 1;
        owed_port = dut.u_arb.s_wr_req_target;
        clash_rd++;
      end
      if (dut.u_arb.clash && wr_served) begin
        owed = 0;
        owed_port = dut.u_arb.s_rd_req_target;
        clash_wr++;
      end
    end
  end

  // sequence helpers, all on the falling edge
  function automatic bit idle();
    bit busy;
    busy = aw_q.size() > 0 || w_q.size() > 0 || b_q.size() > 0 || ar_q.size() > 0 ||
        r_q.size() > 0 || wr_budget > 0 || rd_budget > 0 || wr_directed_q.size() > 0 ||
        rd_directed_q.size() > 0;
    for (int t = 0; t < NUM_TGT; t++) busy |= tq[t].size() > 0;
    return !busy;
  endfunction

  task automatic wait_idle(input string phase, input int limit);
    int waited;
    waited = 0;
    while (!idle() && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (!idle()) begin
      fail($sformatf("%s did not finish within %0d cycles", phase, limit));
      wr_budget = 0;
      rd_budget = 0;
    end
    repeat (4) @(negedge clk);
    for (int t = 0; t < NUM_TGT; t++) begin
      if (acc_count[t] != exp_acc_count[t]) begin
        fail($sformatf(
             "%s: target %0d reached %0d times, expected %0d",
             phase,
             t,
             acc_count[t],
             exp_acc_count[t]
             ));
        exp_acc_count[t] = acc_count[t];
      end
    end
  endtask

  task automatic start_reset(input int length);
    reset_req_len = length;
    reset_req_seq++;
  endtask

  task automatic wait_reset_release();
    @(negedge clk);
    while (!rst_n) @(negedge clk);
  endtask

  task automatic settings(input int valid, input int b_pct, input int r_pct, input int ready,
                          input int lat);
    valid_pct = valid;
    bready_pct = b_pct;
    rready_pct = r_pct;
    tgt_ready_pct = ready;
    tgt_lat_min = 1;
    tgt_lat_max = lat;
  endtask

  function automatic burst_t single(input logic [23:0] addr);
    burst_t b;
    b.id = ID_W'($urandom);
    b.addr = addr;
    b.len = 8'd0;
    b.size = 3'd4;
    b.burst = 2'b01;
    return b;
  endfunction

  task automatic check_stream(input string name, input longint log[$], input int beats);
    if (log.size() != beats) begin
      fail($sformatf("%s: %0d beats, expected %0d", name, log.size(), beats));
    end else if (log[beats-1] - log[0] != longint'(beats) - 1) begin
      fail($sformatf("%s: %0d beats took %0d cycles", name, beats, log[beats-1] - log[0] + 1));
    end else begin
      $display("%s: %0d beats in %0d cycles", name, beats, log[beats-1] - log[0] + 1);
    end
  endtask

  // sequence
  int seed;
  int mismatches;
  logic [23:0] edges[$];
  int rd_before;
  int wr_before;
  int mid_burst = 0;

  initial begin
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_axi_window: NUM_ANT=%0d NUM_LUT=%0d seed=%0d", NUM_ANT, NUM_LUT, seed);

    for (int t = 0; t < NUM_TGT; t++) begin
      acc_count[t] = 0;
      exp_acc_count[t] = 0;
      acc_reads[t] = 0;
      acc_writes[t] = 0;
      last_due[t] = 0;
      for (int w = 0; w < TGT_WORDS; w++) tgt_mem[t][w] = {$urandom, $urandom, $urandom, $urandom};
    end
    exp_mem = tgt_mem;
    for (int i = 0; i < 4; i++) resp_seen[i] = 0;
    while (!rst_n) @(negedge clk);

    // every region edge, one beat each way
    edges.push_back(24'h000000);
    edges.push_back(24'h02fff0);
    edges.push_back(24'h030000);
    edges.push_back(24'h0ffff0);
    edges.push_back(24'h100000 + 24'(NUM_ANT) * 24'h1000);
    edges.push_back(24'h1ffff0);
    edges.push_back(24'h200000 + 24'(NUM_ANT) * 24'h2000);
    edges.push_back(24'h3ffff0);
    edges.push_back(24'hfffff0);
    for (int a = 0; a < NUM_ANT; a++) begin
      edges.push_back(24'h100000 + 24'(a) * 24'h1000);
      edges.push_back(24'h100ff0 + 24'(a) * 24'h1000);
      for (int bank = 0; bank < 2; bank++) begin
        edges.push_back(24'h200000 + 24'(a) * 24'h2000 + 24'(bank) * 24'h1000);
        edges.push_back(
            24'h200000 + 24'(a) * 24'h2000 + 24'(bank) * 24'h1000 +
                        24'(NUM_LUT) * 24'h100 - 24'h10);
        edges.push_back(
            24'h200000 + 24'(a) * 24'h2000 + 24'(bank) * 24'h1000 + 24'(NUM_LUT) * 24'h100);
        edges.push_back(24'h200ff0 + 24'(a) * 24'h2000 + 24'(bank) * 24'h1000);
      end
    end
    settings(100, 100, 100, 100, 1);
    foreach (edges[i]) begin
      wr_directed_q.push_back(single(edges[i]));
      rd_directed_q.push_back(single(edges[i]));
    end
    wait_idle("region edges", 20000);

    // random traffic on both channels
    settings(70, 70, 70, 70, 6);
    err_mix   = 1;
    wr_budget = 300;
    rd_budget = 300;
    wait_idle("random traffic", 400000);

    settings(100, 100, 100, 30, 12);
    wr_budget = 150;
    rd_budget = 150;
    wait_idle("slow targets", 400000);

    // both channels on one port
    settings(100, 100, 100, 100, 1);
    err_mix   = 0;
    tgt_pick  = 0;
    clash_rd  = 0;
    clash_wr  = 0;
    wr_budget = 60;
    rd_budget = 60;
    wait_idle("shared port", 100000);
    $display("shared port: %0d read and %0d write handshakes won against the other engine",
             clash_rd, clash_wr);
    if (clash_rd < 20 || clash_wr < 20) fail("engines rarely met on the shared port");
    tgt_pick = -1;

    // throughput on an always ready target
    for (int lat = 1; lat <= 4; lat += 3) begin
      settings(100, 100, 100, 100, lat);
      tgt_lat_min = lat;
      r_log.delete();
      rd_directed_q.push_back(single(24'h001000));
      rd_directed_q[0].len = 8'd255;
      wait_idle("read stream", 10000);
      check_stream($sformatf("read stream, latency %0d", lat), r_log, 256);
      w_log.delete();
      wr_directed_q.push_back(single(24'h002000));
      wr_directed_q[0].len = 8'd255;
      wait_idle("write stream", 10000);
      check_stream($sformatf("write stream, latency %0d", lat), w_log, 256);
      r_log.delete();
      w_log.delete();
      rd_directed_q.push_back(single(24'h004000));
      rd_directed_q[0].len = 8'd255;
      wr_directed_q.push_back(single(24'h200000 + 24'(NUM_ANT - 1) * 24'h2000));
      wr_directed_q[0].len = 8'd255;
      wait_idle("read and write streams", 10000);
      check_stream($sformatf("read beside write, latency %0d", lat), r_log, 256);
      check_stream($sformatf("write beside read, latency %0d", lat), w_log, 256);
    end

    // reads complete while write responses are held back, and the reverse
    settings(80, 0, 100, 80, 4);
    err_mix   = 1;
    wr_budget = 30;
    repeat (300) @(negedge clk);
    rd_budget = 40;
    wr_before = b_seen;
    repeat (3000) begin
      @(negedge clk);
      if (rd_budget == 0 && r_q.size() == 0 && ar_q.size() == 0) break;
    end
    if (rd_budget != 0 || r_q.size() != 0) fail("reads stalled behind held write responses");
    if (b_seen != wr_before || b_q.size() == 0) fail("write responses not held back");
    bready_pct = 100;
    wait_idle("held write responses", 100000);

    settings(80, 100, 0, 80, 4);
    rd_budget = 30;
    repeat (300) @(negedge clk);
    wr_budget = 40;
    rd_before = r_seen;
    repeat (3000) begin
      @(negedge clk);
      if (wr_budget == 0 && b_q.size() == 0 && aw_q.size() == 0) break;
    end
    if (wr_budget != 0 || b_q.size() != 0) fail("writes stalled behind held read data");
    if (r_seen != rd_before || r_q.size() == 0) fail("read data not held back");
    rready_pct = 100;
    wait_idle("held read data", 100000);

    // reset in mid-burst, then a transfer in the first cycle after it
    for (int i = 0; i < 8; i++) begin
      settings(80, 80, 80, 70, 5);
      err_mix   = 1;
      long_only = i % 2;
      wr_budget = 1000;
      rd_budget = 1000;
      repeat (20 + $urandom_range(300)) @(negedge clk);
      wr_budget = 0;
      rd_budget = 0;
      if (w_q.size() > 0 && r_q.size() > 0) mid_burst++;
      start_reset(1 + $urandom_range(3));
      wr_directed_q.push_back(single(24'h200000));
      wr_directed_q[0].len = 8'd3;
      rd_directed_q.push_back(single(24'h000100));
      rd_directed_q[0].len = 8'd3;
      wait_reset_release();
      if (!(awvalid && arvalid && wvalid && awready && arready)) begin
        fail("no transfer taken in the first cycle after reset");
      end
      long_only = 0;
      wr_budget = 10;
      rd_budget = 10;
      wait_idle("reset in mid-burst", 200000);
    end

    if (mid_burst < 4)
      fail($sformatf("only %0d of 8 resets met bursts on both channels", mid_burst));

    // final memory contents against the expected image
    mismatches = 0;
    for (int t = 0; t < NUM_TGT; t++) begin
      for (int w = 0; w < TGT_WORDS; w++) begin
        if (tgt_mem[t][w] !== exp_mem[t][w]) mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf("%0d target words differ from the expected image", mismatches));

    $display("tb_axi_window: %0d write bursts, %0d read beats (okay %0d, slverr %0d, decerr %0d)",
             b_seen, r_seen, resp_seen[0], resp_seen[2], resp_seen[3]);
    $display("tb_axi_window: %0d of 8 resets met bursts on both channels", mid_burst);
    if (errors == 0) $display("tb_axi_window: PASS");
    else $display("tb_axi_window: FAIL with %0d errors", errors);
    $finish;
  end

  initial begin
    #20000000;
    $display("tb_axi_window: FAIL, time limit reached");
    $finish;
  end

endmodule
