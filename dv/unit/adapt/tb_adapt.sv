`include "hdfe_defs.vh"

module tb_adapt;

  parameter int NUM_ANT = 4;
  parameter int NUM_LUT = 12;
  parameter int NUM_COEF = 40;
  parameter int NUM_LANES = 64;

  localparam int STAT_REGS = 9;
  localparam int MAT_ENTRIES = 1088;

  // clock, resets, cycle count
  logic clk = 0;
  logic rst_n = 0;
  logic eng_soft = 0;
  longint cycle = 0;
  int errors = 0;

  initial forever #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  wire eng_rst_n = rst_n & ~eng_soft;

  // engine inputs
  logic [NUM_ANT-1:0] path_rst_n = '1;
  logic [NUM_ANT-1:0] adapt_en = '0;
  logic [NUM_ANT-1:0] eng_owner = '0;
  logic [NUM_ANT*512-1:0] act_grp;
  logic capture_done = 0;
  logic [NUM_ANT*32-1:0] epoch = '0;
  logic [NUM_ANT-1:0] act_bank = '0;
  wire [NUM_ANT-1:0] eng_flip_req;
  logic [1:0] capture_ant = 0;
  logic reg_sel = 0;
  logic reg_write = 0;
  logic [15:0] reg_addr = 0;
  logic [31:0] reg_wdata = 0;
  logic [31:0] reg_wmask = 0;
  logic mat_req_valid = 0;
  logic mat_req_write = 0;
  logic [13:0] mat_req_addr = 0;

  wire processing;
  wire cap_rd_en;
  wire [32:0] cap_rd_addr;
  wire [767:0] cap_rd_data;
  wire [31:0] reg_rdata;
  wire reg_mapped;
  wire reg_wr_error;
  wire [3:0] ev_engine;
  wire [NUM_ANT-1:0] eng_idle;
  wire mat_req_ready;
  wire mat_rsp_valid;
  wire [127:0] mat_rsp_rdata;
  wire mat_rsp_err;

  hdfe_adapt_engine #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_rst_n       (eng_rst_n),
      .path_rst_n      (path_rst_n),
      .adapt_en        (adapt_en),
      .eng_owner       (eng_owner),
      .act_grp         (act_grp),
      .epoch           (epoch),
      .act_bank        (act_bank),
      .capture_done    (capture_done),
      .capture_ant     (capture_ant),
      .capture_epoch   (epoch[32*capture_ant+:32]),
      .capture_bank    (act_bank[capture_ant]),
      .processing      (processing),
      .cap_rd_en       (cap_rd_en),
      .cap_rd_addr     (cap_rd_addr),
      .cap_rd_data     (cap_rd_data),
      .reg_sel         (reg_sel),
      .reg_write       (reg_write),
      .reg_addr        (reg_addr),
      .reg_wdata       (reg_wdata),
      .reg_wmask       (reg_wmask),
      .reg_rdata       (reg_rdata),
      .reg_mapped      (reg_mapped),
      .reg_wr_error    (reg_wr_error),
      .ev_engine       (ev_engine),
      .eng_idle        (eng_idle),
      .eng_flip_req    (eng_flip_req),
      .eng_flip_epoch  (),
      .eng_flip_bank   (),
      .eng_flip_done   ('0),
      .eng_flip_refused('0),
      .bld_req_valid  (),
      .bld_req_ready  ('1),
      .bld_req_write  (),
      .bld_req_addr   (),
      .bld_req_wdata  (),
      .bld_rsp_valid  ('0),
      .bld_rsp_rdata  ('0),
      .bld_rsp_err    ('0),
      .bld_work_bank  ('0),
      .s_mat_req_valid (mat_req_valid),
      .s_mat_req_ready (mat_req_ready),
      .s_mat_req_write (mat_req_write),
      .s_mat_req_addr  (mat_req_addr),
      .s_mat_req_wdata (128'd0),
      .s_mat_req_wen   (4'hf),
      .s_mat_rsp_valid (mat_rsp_valid),
      .s_mat_rsp_rdata (mat_rsp_rdata),
      .s_mat_rsp_err   (mat_rsp_err)
  );

  // capture buffer with its engine port
  logic xu_we = 0;
  logic [10:0] xu_addr = 0;
  logic [255:0] x_wdata, u_wdata, y_wdata;
  logic y_we = 0;
  logic [10:0] y_addr = 0;
  logic filling = 0;
  logic cap_req_valid = 0;
  logic [13:0] cap_req_addr = 0;
  wire cap_req_ready;
  wire cap_rsp_valid;
  wire [127:0] cap_rsp_rdata;
  wire cap_rsp_err;
  wire write_pending;
  wire bus_write;

  hdfe_obs_capbuf u_buf (
      .clk            (clk),
      .hw_rst_n       (rst_n),
      .bus_block      (~eng_rst_n | processing | filling),
      .xu_we          (xu_we),
      .xu_addr        (xu_addr),
      .x_wdata        (x_wdata),
      .u_wdata        (u_wdata),
      .y_we           (y_we),
      .y_addr         (y_addr),
      .y_wdata        (y_wdata),
      .write_pending  (write_pending),
      .bus_write      (bus_write),
      .eng_rd_en      (cap_rd_en & processing),
      .eng_rd_addr    (cap_rd_addr),
      .eng_rd_data    (cap_rd_data),
      .s_cap_req_valid(cap_req_valid),
      .s_cap_req_ready(cap_req_ready),
      .s_cap_req_write(1'b0),
      .s_cap_req_addr (cap_req_addr),
      .s_cap_req_wdata(128'd0),
      .s_cap_req_wen  (4'h0),
      .s_cap_rsp_valid(cap_rsp_valid),
      .s_cap_rsp_rdata(cap_rsp_rdata),
      .s_cap_rsp_err  (cap_rsp_err)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // capture buffer model
  logic [255:0] cap_model[3][2048];

  task automatic fill_buffer(input int words);
    @(negedge clk);
    filling = 1;
    repeat (4) @(negedge clk);
    for (int i = 0; i < words; i++) begin
      int w = words == 2048 ? i : $urandom_range(2047);
      @(negedge clk);
      xu_we = 1;
      y_we = 1;
      xu_addr = 11'(w);
      y_addr = words == 2048 ? 11'(i) : 11'($urandom_range(2047));
      for (int k = 0; k < 8; k++) begin
        x_wdata[32*k+:32] = $urandom;
        u_wdata[32*k+:32] = $urandom;
        y_wdata[32*k+:32] = $urandom;
      end
      cap_model[0][xu_addr] = x_wdata;
      cap_model[1][xu_addr] = u_wdata;
      cap_model[2][y_addr]  = y_wdata;
    end
    @(negedge clk);
    xu_we = 0;
    y_we = 0;
    filling = 0;
  endtask

  // engine reads of the buffer are checked against the model
  logic rd_check = 0;
  logic [32:0] rd_addr_q;

  always @(posedge clk) begin
    if (rst_n && rd_check) begin
      for (int s = 0; s < 3; s++) begin
        if (cap_rd_data[256*s+:256] !== cap_model[s][rd_addr_q[11*s+:11]])
          fail($sformatf("engine read of signal %0d word %0d", s, rd_addr_q[11*s+:11]));
      end
    end
    rd_check  <= cap_rd_en & processing;
    rd_addr_q <= cap_rd_addr;
  end

  // capture buffer bus reads: refused while processing
  typedef struct {
    longint due;
    bit err;
    logic [127:0] data;
  } cap_rsp_t;
  cap_rsp_t cap_q[$];
  int cap_bus_pct = 0;

  always @(posedge clk) begin
    if (rst_n && cap_req_valid && cap_req_ready) begin
      cap_rsp_t r;
      int sig;
      int word;
      sig = int'(cap_req_addr[13:12]);
      word = int'(cap_req_addr[11:1]);
      r.due = cycle + 3;
      r.err = ~eng_rst_n | processing | filling;
      r.data = cap_model[sig][word][128*cap_req_addr[0]+:128];
      cap_q.push_back(r);
    end
  end

  always @(negedge clk) begin
    cap_req_valid = rst_n && $urandom_range(99) < cap_bus_pct;
    cap_req_addr  = {2'($urandom_range(2)), 12'($urandom)};
  end

  always @(posedge clk) begin
    if (rst_n && cap_rsp_valid) begin
      if (cap_q.size() == 0) fail("capture response with nothing open");
      else begin
        cap_rsp_t r;
        r = cap_q.pop_front();
        if (r.due != cycle) fail($sformatf("capture response latency, due %0d", r.due));
        if (r.err != cap_rsp_err)
          fail($sformatf("capture response err %0d, expected %0d", cap_rsp_err, r.err));
        if (!r.err && r.data !== cap_rsp_rdata) fail("capture response data");
      end
    end
  end

  // matrix memory shadow, from the memory's write port
  logic [63:0] mat_shadow[MAT_ENTRIES];

  bit mat_known[MAT_ENTRIES];

  always @(posedge clk) begin
    if (u_dut.mat_we) begin
      mat_shadow[u_dut.mat_waddr] <= u_dut.mat_wdata;
      mat_known[u_dut.mat_waddr]  <= 1;
    end
  end

  // coefficient status word, from the coefficient writes
  logic [15:0] coef_seq;
  bit coef_valid;

  always @(posedge clk) begin
    if (!eng_rst_n) begin
      coef_seq   <= '0;
      coef_valid <= 1'b0;
    end else if (u_dut.mat_we && u_dut.mat_waddr == 1024) begin
      coef_seq   <= coef_seq + 16'd1;
      coef_valid <= 1'b0;
    end else if (u_dut.mat_we && u_dut.mat_waddr == 1024 + NUM_COEF - 1) begin
      coef_valid <= 1'b1;
    end
  end

  // matrix window beats
  typedef struct {
    longint due;
    bit err;
    bit [1:0] known;
    logic [127:0] data;
  } mat_rsp_t;
  mat_rsp_t mat_q[$];
  int mat_bus_pct = 0;

  function automatic bit mat_expect_known(input int entry);
    return entry >= 1024 + NUM_COEF || mat_known[entry];
  endfunction

  function automatic logic [63:0] mat_expect(input int entry);
    if (entry == 1024 + `HDFE_COEF_STATUS) return {47'd0, coef_valid, coef_seq};
    if (entry >= 1024 + NUM_COEF) return 64'd0;
    return mat_shadow[entry];
  endfunction

  always @(posedge clk) begin
    if (rst_n && mat_req_valid && mat_req_ready) begin
      mat_rsp_t r;
      int w;
      w = int'(mat_req_addr);
      r.due = cycle + 3;
      r.err = mat_req_write | processing;
      r.data = {mat_expect(2 * w + 1), mat_expect(2 * w)};
      r.known = {mat_expect_known(2 * w + 1), mat_expect_known(2 * w)};
      mat_q.push_back(r);
    end
  end

  always @(negedge clk) begin
    mat_req_valid = rst_n && $urandom_range(99) < mat_bus_pct;
    mat_req_write = $urandom_range(9) == 0;
    mat_req_addr  = 14'($urandom_range(543));
  end

  always @(posedge clk) begin
    if (rst_n && mat_rsp_valid) begin
      if (mat_q.size() == 0) fail("matrix response with nothing open");
      else begin
        mat_rsp_t r;
        r = mat_q.pop_front();
        if (r.due != cycle) fail("matrix response latency");
        if (r.err != mat_rsp_err)
          fail($sformatf("matrix response err %0d, expected %0d", mat_rsp_err, r.err));
        if (!r.err && ((r.known[0] && r.data[63:0] !== mat_rsp_rdata[63:0]) ||
                       (r.known[1] && r.data[127:64] !== mat_rsp_rdata[127:64])))
          fail($sformatf("matrix response data %h, expected %h", mat_rsp_rdata, r.data));
      end
    end
  end

  // register access, combinational answer in the access cycle
  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            input logic [31:0] mask, output logic [31:0] rdata, output bit err);
    @(negedge clk);
    reg_sel   = 1;
    reg_write = write;
    reg_addr  = addr;
    reg_wdata = data;
    reg_wmask = mask;
    #0.5;
    rdata = reg_rdata;
    err   = ~reg_mapped | (write & (mask != 0) & reg_wr_error);
    @(posedge clk);
    #0.1;
    reg_sel   = 0;
    reg_write = 0;
  endtask

  task automatic reg_w(input logic [15:0] addr, input logic [31:0] data, input bit exp_err = 0,
                       input logic [31:0] mask = '1);
    logic [31:0] rdata;
    bit err;
    reg_access(1, addr, data, mask, rdata, err);
    if (err != exp_err) fail($sformatf("write 0x%04x err %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic reg_r(input logic [15:0] addr, output logic [31:0] rdata, input bit exp_err = 0);
    bit err;
    reg_access(0, addr, 0, 0, rdata, err);
    if (err != exp_err) fail($sformatf("read 0x%04x err %0d, expected %0d", addr, err, exp_err));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask = '1);
    logic [31:0] rdata;
    reg_r(addr, rdata);
    if ((rdata & mask) !== (expected & mask))
      fail($sformatf("read 0x%04x = 0x%08x, expected 0x%08x", addr, rdata, expected));
  endtask

  function automatic logic [15:0] ant_addr(input int ant, input int off);
    return 16'(32'h1000 + 32'h400 * ant + off);
  endfunction

  // register file checks
  localparam logic [15:0] RW_ADDR[9] = '{
      16'h0800,
      16'h0804,
      16'h0808,
      16'h080c,
      16'h0810,
      16'h0814,
      16'h0818,
      16'h081c,
      16'h0820
  };
  localparam logic [31:0] RW_RESET[9] = '{
      32'h0,
      32'h4000,
      32'h358637bd,
      32'h3649539c,
      32'h40800000,
      32'h3dcccccd,
      32'h00400043,
      32'h3f800000,
      32'h00002000
  };
  localparam logic [31:0] RW_MASK[9] = '{
      32'h1,
      32'hffff,
      '1,
      '1,
      '1,
      '1,
      32'hffff00ff,
      '1,
      32'hffff
  };

  logic [31:0] coef_model[NUM_ANT][16];

  // default coefficient set of the build
  function automatic logic [31:0] coef_default(input int word);
    logic [31:0] large_set[10];
    logic [31:0] small_set[6];
    large_set = '{`HDFE_DEF_COEF_MAP0_LARGE, `HDFE_DEF_COEF_MAP1_LARGE, `HDFE_DEF_COEF_MAP2_LARGE,
              `HDFE_DEF_COEF_MAP3_LARGE, `HDFE_DEF_COEF_MAP4_LARGE, `HDFE_DEF_COEF_MAP5_LARGE,
              `HDFE_DEF_COEF_MAP6_LARGE, `HDFE_DEF_COEF_MAP7_LARGE, `HDFE_DEF_COEF_MAP8_LARGE,
              `HDFE_DEF_COEF_MAP9_LARGE};
    small_set = '{`HDFE_DEF_COEF_MAP0_SMALL, `HDFE_DEF_COEF_MAP1_SMALL, `HDFE_DEF_COEF_MAP2_SMALL,
              `HDFE_DEF_COEF_MAP3_SMALL, `HDFE_DEF_COEF_MAP4_SMALL, `HDFE_DEF_COEF_MAP5_SMALL};
    if (NUM_COEF > 24) return word < 10 ? large_set[word] : 32'h0;
    return word < 6 ? small_set[word] : 32'h0;
  endfunction

  task automatic check_registers();
    logic [31:0] value;
    for (int i = 0; i < 9; i++) reg_expect(RW_ADDR[i], RW_RESET[i]);
    for (int i = 0; i < 9; i++) begin
      value = $urandom;
      reg_w(RW_ADDR[i], value);
      reg_expect(RW_ADDR[i], value & RW_MASK[i]);
      reg_w(RW_ADDR[i], ~value, 0, 32'h0);
      reg_expect(RW_ADDR[i], value & RW_MASK[i]);
      reg_w(RW_ADDR[i], ~value, 0, 32'h0000_ff00);
      reg_expect(RW_ADDR[i], ((value & 32'hffff_00ff) | (~value & 32'h0000_ff00)) & RW_MASK[i]);
      reg_w(RW_ADDR[i], RW_RESET[i]);
    end
    for (int a = 'h840; a <= 'h86c; a += 4) begin
      reg_expect(16'(a), 0);
      reg_w(16'(a), $urandom, 1);
    end
    foreach (RW_ADDR[i]) reg_expect(RW_ADDR[i], RW_RESET[i]);
    for (int a = 'h870; a < 'h1000; a += 4 + 4 * $urandom_range(40)) begin
      reg_r(16'(a), value, 1);
      reg_w(16'(a), $urandom, 1);
    end
    reg_r(16'h0824, value, 1);
    reg_r(16'h083c, value, 1);
    reg_r(16'h0ffc, value, 1);
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      for (int off = 'h1c0; off <= 'h1e0; off += 4) begin
        reg_expect(ant_addr(ant, off), 0);
        reg_w(ant_addr(ant, off), $urandom, 1);
      end
      for (int off = 'h1e4; off <= 'h1fc; off += 4) reg_r(ant_addr(ant, off), value, 1);
      for (int w = 0; w < 16; w++) begin
        coef_model[ant][w] = coef_default(w);
        reg_expect(ant_addr(ant, 'h180 + 4 * w), coef_model[ant][w]);
      end
    end
  endtask

  task automatic check_coef_maps();
    logic [31:0] value;
    for (int round = 0; round < 4; round++) begin
      for (int ant = 0; ant < NUM_ANT; ant++) begin
        for (int w = 0; w < 16; w++) begin
          bit owned = $urandom_range(3) == 0;
          eng_owner[ant] = owned;
          value = $urandom;
          reg_w(ant_addr(ant, 'h180 + 4 * w), value, owned);
          if (!owned && w < (NUM_COEF + 3) / 4) coef_model[ant][w] = value & 32'h7f7f7f7f;
          eng_owner[ant] = 0;
          reg_expect(ant_addr(ant, 'h180 + 4 * w), coef_model[ant][w]);
        end
      end
    end
    for (int ant = 0; ant < NUM_ANT; ant++) begin
      for (int c = 0; c < NUM_COEF; c++) begin
        if (u_dut.coef_maps[(ant*NUM_COEF+c)*7+:7] !== coef_model[ant][c/4][8*(c%4)+:7])
          fail($sformatf("coefficient map of antenna %0d coefficient %0d", ant, c));
      end
    end
  endtask

  // processing runs with disturbances
  typedef enum int {
    NONE,
    PATH_RESET,
    OTHER_RESET,
    OWNER_LOSS,
    DISABLE,
    ENGINE_RESET,
    MODE_FLIP
  } disturb_t;

  int runs_started = 0;
  int runs_matrix = 0;
  int runs_aborted = 0;
  int runs_failed = 0;
  int runs_skipped = 0;
  int runs_halted = 0;

  // observed unit events
  logic align_end_seen;
  logic matrix_seen;
  longint matrix_cycle;
  logic ev_matrix_seen;
  logic refused_seen;
  logic halt_seen;
  int refusals[NUM_ANT];
  int refuse_limit = 4;
  bit halted[NUM_ANT];
  logic solve_seen;
  logic solve_refused_seen;
  logic write_allowed = 0;
  logic run_live = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
    end else if (run_live && (u_dut.align_done || u_dut.align_fail)) align_end_seen <= 1;
    if (run_live && u_dut.acc_done) begin
      matrix_seen  <= 1;
      matrix_cycle <= cycle;
    end
    if (ev_engine[1]) ev_matrix_seen <= 1;
    if (rst_n && ev_engine[3]) fail("rollback event");
    if (ev_engine[0]) halt_seen <= 1;
    if (ev_engine[2]) refused_seen <= 1;
    if (rst_n && |eng_flip_req) fail("flip request without a builder");
    if (run_live && u_dut.solve_done) begin
      solve_seen <= 1;
      solve_refused_seen <= u_dut.solve_refused;
    end
    if (rst_n && u_dut.mat_we && !write_allowed) fail("matrix write outside accumulation");
  end

  // writes pass from the accumulator's start up to its done, or an abort
  always @(posedge clk) begin
    if (u_dut.acc_start || u_dut.solve_start) write_allowed <= 1;
    if (u_dut.acc_done || u_dut.solve_done || u_dut.abort || !eng_rst_n) write_allowed <= 0;
  end

  // the iteration state restarts when the engine takes an antenna again
  task automatic set_owner(input int a, input bit own, input bit en);
    if ((own & en) && !(eng_owner[a] & adapt_en[a])) begin
      halted[a]   = 0;
      refusals[a] = 0;
    end
    eng_owner[a] = own;
    adapt_en[a]  = en;
  endtask

  task automatic one_run();
    int ant = $urandom_range(NUM_ANT - 1);
    bit mo = $urandom_range(2) == 0;
    bit owned;
    bit path_down = $urandom_range(15) == 0;
    bit eligible;
    disturb_t kind;
    int delay;
    longint done_cycle;
    logic [31:0] aborts_before, aborts_after, status, value, refusals_before;
    bit expect_abort = 0;
    bit disturbed = 0;
    int other;
    int timeout;

    if ($urandom_range(3) == 0) fill_buffer(8);
    reg_w(16'h0800, {31'd0, mo});
    for (int a = 0; a < NUM_ANT; a++) begin
      bit own;
      bit en;
      if (runs_started + runs_skipped > 0 && $urandom_range(19) != 0) continue;
      own = $urandom_range(3) != 0;
      en  = own ? $urandom_range(7) != 0 : $urandom_range(1);
      set_owner(a, own, en);
    end
    @(negedge clk);
    owned = eng_owner[ant] & adapt_en[ant];
    eligible = (mo | (owned & !halted[ant])) & ~path_down;
    reg_r(16'h086c, aborts_before);
    reg_r(ant_addr(ant, 'h1cc), refusals_before);
    kind  = disturb_t'($urandom_range(9) < 4 ? 0 : $urandom_range(6));
    delay = $urandom_range(kind == NONE ? 0 : 500);
    other = (ant + 1 + $urandom_range(NUM_ANT - 2)) % NUM_ANT;

    @(negedge clk);
    path_rst_n[ant] = ~path_down;
    capture_ant = 2'(ant);
    capture_done = 1;
    align_end_seen = 0;
    matrix_seen = 0;
    ev_matrix_seen = 0;
    refused_seen = 0;
    halt_seen = 0;
    solve_seen = 0;
    solve_refused_seen = 0;
    done_cycle = cycle;
    @(negedge clk);
    capture_done = 0;
    capture_ant  = 2'($urandom);
    if (processing !== eligible) begin
      fail($sformatf(
           "processing %0d after capture of antenna %0d, expected %0d", processing, ant, eligible));
    end
    path_rst_n[ant] = 1;
    if (!eligible) begin
      runs_skipped++;
      repeat (4) @(negedge clk);
      if (processing) fail("processing without an eligible capture");
      return;
    end
    runs_started++;
    run_live = 1;

    // busy antenna refuses map writes
    if ($urandom_range(3) == 0 && !eng_owner[ant])
      reg_w(ant_addr(ant, 'h180), $urandom, processing);

    if (eng_idle[ant] !== 1'b0) fail("engine idle while processing the antenna");

    for (int i = 0; i < delay && processing; i++) @(negedge clk);
    if (kind != NONE && processing) begin
      disturbed = 1;
      case (kind)
        PATH_RESET: begin
          path_rst_n[ant] = 0;
          expect_abort = 1;
        end
        OTHER_RESET: path_rst_n[other] = 0;
        OWNER_LOSS: begin
          set_owner(ant, 0, adapt_en[ant]);
          expect_abort = !mo;
        end
        DISABLE: begin
          set_owner(ant, eng_owner[ant], 0);
          expect_abort = !mo;
        end
        ENGINE_RESET: begin
          eng_soft = 1;
          expect_abort = 1;
          for (int a = 0; a < NUM_ANT; a++) begin
            halted[a]   = 0;
            refusals[a] = 0;
          end
        end
        MODE_FLIP: begin
          reg_w(16'h0800, {31'd0, ~mo});
        end
        default: ;
      endcase
      if (expect_abort) run_live = 0;
    end
    if (expect_abort) begin
      @(negedge clk);
      if (processing) fail("processing after an abort condition");
      run_live = 0;
      repeat ($urandom_range(4)) @(negedge clk);
    end
    eng_soft = 0;
    path_rst_n = '1;

    timeout = 200000;
    while (processing && timeout > 0) begin
      @(negedge clk);
      timeout--;
    end
    if (timeout == 0) fail("processing never ended");
    run_live = 0;
    repeat (3) @(negedge clk);

    reg_r(16'h086c, aborts_after);
    reg_r(16'h0840, status);
    if (status[0]) fail("ENG_STATUS processing bit after the run");
    if (status[5:4] != 2'(ant)) fail("ENG_STATUS antenna");
    if (status[11:8] != 0) fail("ENG_STATUS phase after the run");
    if (expect_abort) begin
      runs_aborted++;
      if (aborts_after != aborts_before + 1) fail("ENG_ABORTS did not count the abort");
      if (ev_matrix_seen != matrix_seen) fail("matrix event does not match the accumulation");
    end else begin
      if (aborts_after != aborts_before) fail("ENG_ABORTS counted a run that was not aborted");
      if (matrix_seen) begin
        runs_matrix++;
        if (!ev_matrix_seen) fail("no matrix event");
        if (!status[1]) fail("ENG_STATUS matrix bit clear after a matrix");
        if (status[2]) fail("ENG_STATUS align fail bit after a matrix");
        reg_expect(16'h0844, 32'(matrix_cycle - done_cycle));
        reg_expect(16'h0848, u_dut.u_accum.cycles);
        reg_expect(16'h084c, {24'd0, u_dut.u_accum.passes});
        reg_expect(16'h0868, u_dut.u_accum.valid_count);
        if (!mo && !solve_seen) fail("no solve after a matrix outside matrix-only mode");
        if (mo && solve_seen) fail("solve in matrix-only mode");
        if (!mo && solve_seen) begin
          if (solve_refused_seen) begin
            refusals[ant]++;
            if (refusals[ant] >= refuse_limit) halted[ant] = 1;
          end else begin
            refusals[ant] = 0;
          end
        end
        if (halt_seen != (halted[ant] && !mo && solve_refused_seen)) fail("halt event");
        if (halt_seen) runs_halted++;
        if (refused_seen != (solve_seen && solve_refused_seen)) fail("solver refusal event");
        reg_expect(ant_addr(ant, 'h1cc), refusals_before + (refused_seen ? 1 : 0));
        if (refused_seen && status[15:12] != u_dut.u_solver.reason)
          fail("ENG_STATUS refusal reason");
      end else begin
        runs_failed++;
        if (!status[2]) fail("ENG_STATUS align fail bit clear after a failed alignment");
        if (ev_matrix_seen) fail("matrix event after a failed alignment");
      end
    end
    if (align_end_seen) begin
      reg_expect(16'h0850, {24'd0, u_dut.u_align.lag});
      reg_expect(16'h0854, u_dut.u_align.frac);
      reg_expect(16'h0858, u_dut.u_align.gain_i);
      reg_expect(16'h085c, u_dut.u_align.gain_q);
      reg_expect(16'h0860, u_dut.u_align.err);
      reg_expect(16'h0864, u_dut.u_align.z_peak);
    end
    for (int a = 0; a < NUM_ANT; a++) begin
      if (!eng_idle[a]) fail("engine not idle between runs");
      reg_expect(ant_addr(a, 'h1c0), {
                 8'd0, 4'(refusals[a]), 8'd0, halted[a] ? 4'd2 : 4'd0, 3'd0, halted[a], 4'd0},
                 32'h00ff_0f1f);
    end
    if (disturbed && kind == MODE_FLIP) reg_w(16'h0800, {31'd0, mo});
  endtask

  int runs = 40;
  int seed = 1;

  initial begin
    void'($value$plusargs("RUNS=%d", runs));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int i = 0; i < NUM_ANT * 512; i += 32) act_grp[i+:32] = $urandom;

    repeat (4) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    check_registers();
    check_coef_maps();
    fill_buffer(2048);
    refuse_limit = $urandom_range(1, 3);
    reg_w(16'h0818, 32'h0040_0003 | (refuse_limit << 4));
    cap_bus_pct = 30;
    mat_bus_pct = 40;
    for (int i = 0; i < runs; i++) one_run();

    // reset in the middle of traffic
    cap_bus_pct = 0;
    mat_bus_pct = 0;
    repeat (8) @(negedge clk);
    if (cap_q.size() != 0 || mat_q.size() != 0) fail("responses left open");

    $display(
        "runs: %0d started, %0d matrices, %0d aborted, %0d failed alignments, %0d not eligible, %0d halts",
        runs_started, runs_matrix, runs_aborted, runs_failed, runs_skipped, runs_halted);
    for (int a = 0; a < NUM_ANT; a++)
    $display("antenna %0d: %0d consecutive refusals, halted %0d", a, refusals[a], halted[a]);
    if (runs_matrix == 0 || runs_aborted == 0) fail("a run kind was never reached");
    if (errors == 0) $display("tb_adapt: PASS");
    else $display("tb_adapt: FAIL %0d errors", errors);
    $finish;
  end

  initial begin
    #50000000;
    $display("tb_adapt: FAIL watchdog");
    $finish;
  end

endmodule
