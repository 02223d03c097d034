`include "hdfe_defs.vh"

module tb_dpd;

  parameter int NUM_LUT = 12;

  localparam int LATENCY = 28;
  localparam int MAX_PAIRS = 16384;
  localparam int MAX_BUS = 8192;
  localparam int MAX_GROUPS = 16;
  localparam int FINAL_SEGMENT = 15;
  localparam int TIMEOUT = 2000000;

  // pair line: segment, group, bank, sideband, data
  localparam int PAIR_LINE_W = 84;
  // bus line: segment, op, control, expected error, enables, address, data
  localparam int BUS_LINE_W = 164;
  localparam logic [3:0] OP_WRITE = 4'd1;
  localparam logic [3:0] OP_READ = 4'd2;

  logic clk;
  logic hw_rst_n;
  logic rst_n;
  logic adv;
  logic [`HDFE_GRP_W-1:0] act_grp;
  logic act_bank;
  logic eng_owner;
  logic tok_busy;
  logic tok_force;
  logic lut_busy;
  logic [`HDFE_DAC_W-1:0] s_data;
  logic [`HDFE_SB_W-1:0] s_sb;

  logic [2*NUM_LUT*`HDFE_LUT_INDEX_W-1:0] entry;
  logic [2*NUM_LUT*`HDFE_LUT_FRAC_W-1:0] frac;
  logic [2*NUM_LUT*`HDFE_CPLX_W-1:0] sig;
  logic [`HDFE_DAC_W-1:0] centre;
  logic [`HDFE_SB_W-1:0] centre_sb;

  logic [`HDFE_DAC_W-1:0] m_data;
  logic [`HDFE_SB_W-1:0] m_sb;
  logic [`HDFE_DAC_W-1:0] cap_x;
  logic [`HDFE_DAC_W-1:0] cap_u;
  logic [`HDFE_SB_W-1:0] cap_sb;
  logic [31:0] sat_count;

  logic req_valid;
  logic req_ready;
  logic req_write;
  logic [8:0] req_addr;
  logic [`HDFE_AXI_DATA_W-1:0] req_wdata;
  logic [3:0] req_wen;
  logic rsp_valid;
  logic [`HDFE_AXI_DATA_W-1:0] rsp_rdata;
  logic rsp_err;

  hdfe_dpd_basis #(
      .NUM_LUT(NUM_LUT)
  ) u_basis (
      .clk    (clk),
      .rst_n  (rst_n),
      .adv    (adv),
      .act_grp(act_grp),
      .s_data (s_data),
      .s_sb   (s_sb),
      .m_entry(entry),
      .m_frac (frac),
      .m_sig  (sig),
      .m_data (centre),
      .m_sb   (centre_sb)
  );

  hdfe_dpd_actuator #(
      .NUM_LUT(NUM_LUT)
  ) u_actuator (
      .clk            (clk),
      .rst_n          (rst_n),
      .hw_rst_n       (hw_rst_n),
      .adv            (adv),
      .act_grp        (act_grp),
      .act_bank       (act_bank),
      .eng_owner      (eng_owner),
      .tok_busy       (tok_busy),
      .sw_flip_busy   (1'b0),
      .s_entry        (entry),
      .s_frac         (frac),
      .s_sig          (sig),
      .s_data         (centre),
      .s_sb           (centre_sb),
      .m_data         (m_data),
      .m_sb           (m_sb),
      .cap_x          (cap_x),
      .cap_u          (cap_u),
      .cap_sb         (cap_sb),
      .sat_count      (sat_count),
      .s_lut_req_valid(req_valid),
      .s_lut_req_ready(req_ready),
      .s_lut_req_write(req_write),
      .s_lut_req_addr (req_addr),
      .s_lut_req_wdata(req_wdata),
      .s_lut_req_wen  (req_wen),
      .s_lut_rsp_valid(rsp_valid),
      .s_lut_rsp_rdata(rsp_rdata),
      .s_lut_rsp_err  (rsp_err),
      .lut_busy       (lut_busy)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [PAIR_LINE_W-1:0] pair_line[MAX_PAIRS];
  logic [BUS_LINE_W-1:0] bus_line[MAX_BUS];
  logic [`HDFE_GRP_W-1:0] groups[MAX_GROUPS];
  logic [`HDFE_DAC_W-1:0] expect_u[MAX_PAIRS];

  int num_pairs;
  int num_bus;
  int stall_pct;
  int seed;
  longint exp_sat;
  int reset_at;
  int expect_checked;
  int errors;
  int checked;
  int bus_done;
  int in_flight;
  int cycles;
  string dir;

  function automatic logic [`HDFE_DAC_W-1:0] pair_data(int p);
    return (p < num_pairs) ? pair_line[p][63:0] : '0;
  endfunction

  function automatic logic [`HDFE_SB_W-1:0] pair_sb(int p);
    return (p < num_pairs) ? pair_line[p][64+:`HDFE_SB_W] : '0;
  endfunction

  task automatic error(string what);
    errors++;
    if (errors <= 20) $display("ERROR %0t %s", $time, what);
  endtask

  // one bus request and its response
  // the segment field and spare control bits are decoded by run_segment or unused
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic bus_op(int index);
    logic [BUS_LINE_W-1:0] line;
    logic [3:0] op;
    logic [7:0] control;
    logic expect_err;
    logic saved_bank;
    line = bus_line[index];
    op = line[156+:4];
    control = line[148+:8];
    expect_err = line[144];
    saved_bank = act_bank;
    if (control[0]) rst_n = 1'b0;
    eng_owner = control[1];
    tok_force = control[2];
    if (control[3]) act_bank = control[4];
    req_valid = 1'b1;
    req_write = (op == OP_WRITE);
    req_wen   = line[140+:4];
    req_addr  = line[128+:9];
    req_wdata = line[127:0];
    while (!req_ready) @(negedge clk);
    @(negedge clk);
    req_valid = 1'b0;
    while (!rsp_valid) @(negedge clk);
    if (rsp_err !== expect_err) begin
      error($sformatf(
            "bus op %0d addr %03h: err %0b, expected %0b", index, line[128+:9], rsp_err, expect_err
            ));
    end else if (op == OP_READ && !expect_err && rsp_rdata !== line[127:0]) begin
      error($sformatf(
            "bus op %0d addr %03h: read %032h, expected %032h",
            index,
            line[128+:9],
            rsp_rdata,
            line[127:0]
            ));
    end
    bus_done++;
    @(negedge clk);
    rst_n = 1'b1;
    eng_owner = 1'b0;
    tok_force = 1'b0;
    act_bank = saved_bank;
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic run_segment(int segment);
    for (int i = 0; i < num_bus; i++) begin
      if (int'(bus_line[i][160+:4]) == segment) bus_op(i);
    end
  endtask

  // token and flip pairs in flight, as the commit engine would see them
  always @(posedge clk) begin
    if (!rst_n) begin
      in_flight <= 0;
    end else if (adv) begin
      in_flight <= in_flight + ((s_sb[`HDFE_SB_TOK] || s_sb[`HDFE_SB_FLIP]) ? 1 : 0) -
          ((m_sb[`HDFE_SB_TOK] || m_sb[`HDFE_SB_FLIP]) ? 1 : 0);
    end
  end

  assign tok_busy = (in_flight != 0) || tok_force;

  initial begin
    int taken;
    int total;
    int out_pair;
    if (!$value$plusargs("dir=%s", dir)) $fatal(1, "no +dir");
    if (!$value$plusargs("pairs=%d", num_pairs)) $fatal(1, "no +pairs");
    if (!$value$plusargs("bus=%d", num_bus)) num_bus = 0;
    if (!$value$plusargs("stall=%d", stall_pct)) stall_pct = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("sat=%d", exp_sat)) exp_sat = -1;
    if (!$value$plusargs("reset=%d", reset_at)) reset_at = -1;
    expect_checked = (reset_at >= 0) ? reset_at - LATENCY + 1 : num_pairs;
    $readmemh({dir, "/pairs.hex"}, pair_line, 0, num_pairs - 1);
    $readmemh({dir, "/groups.hex"}, groups);
    $readmemh({dir, "/expect.hex"}, expect_u, 0, num_pairs - 1);
    if (num_bus > 0) $readmemh({dir, "/bus.hex"}, bus_line, 0, num_bus - 1);
    void'($urandom(seed));

    errors = 0;
    checked = 0;
    bus_done = 0;
    hw_rst_n = 1'b0;
    rst_n = 1'b0;
    adv = 1'b0;
    act_grp = groups[0];
    act_bank = 1'b0;
    eng_owner = 1'b0;
    tok_force = 1'b0;
    s_data = '0;
    s_sb = '0;
    req_valid = 1'b0;
    req_write = 1'b0;
    req_addr = '0;
    req_wdata = '0;
    req_wen = '0;
    repeat (4) @(negedge clk);
    hw_rst_n = 1'b1;
    rst_n = 1'b1;
    @(negedge clk);

    taken = 0;
    total = num_pairs + LATENCY - 1;
    while (taken < total) begin
      // a bus segment runs with the stream held
      if (taken < num_pairs && pair_line[taken][80+:4] != 0) begin
        adv = 1'b0;
        run_segment(int'(pair_line[taken][80+:4]));
        pair_line[taken][80+:4] = 4'd0;
      end
      s_data = pair_data(taken);
      s_sb   = pair_sb(taken);
      if (taken < num_pairs) begin
        act_grp  = groups[pair_line[taken][76+:4]];
        act_bank = pair_line[taken][72];
      end
      adv = ($urandom % 100) >= stall_pct;

      // a path reset whose first cycle advances ends the stream
      if (taken == reset_at) begin
        adv   = 1'b1;
        rst_n = 1'b0;
      end
      @(negedge clk);
      if (!rst_n) break;
      if (adv) begin
        taken++;
        out_pair = taken - LATENCY;
        if (out_pair >= 0 && out_pair < num_pairs) begin
          checked++;
          if (m_data !== expect_u[out_pair]) begin
            error($sformatf(
                  "pair %0d: u %016h, expected %016h (x %016h)",
                  out_pair,
                  m_data,
                  expect_u[out_pair],
                  pair_data(
                      out_pair
                  )
                  ));
          end
          if (m_sb !== pair_sb(out_pair) || cap_sb !== pair_sb(out_pair)) begin
            error($sformatf(
                  "pair %0d: sideband %02h, expected %02h", out_pair, m_sb, pair_sb(out_pair)));
          end
          if (cap_x !== pair_data(out_pair) || cap_u !== m_data) begin
            error($sformatf("pair %0d: capture taps x %016h u %016h", out_pair, cap_x, cap_u));
          end
        end
      end
      cycles++;
      if (cycles > TIMEOUT) $fatal(1, "timeout");
    end
    adv = 1'b0;

    run_segment(FINAL_SEGMENT);
    repeat (2) @(negedge clk);

    if (exp_sat >= 0 && longint'(sat_count) != exp_sat) begin
      error($sformatf("sat_count %0d, expected %0d", sat_count, exp_sat));
    end
    if (errors == 0 && checked == expect_checked) begin
      $display("TB_DPD PASS pairs=%0d bus=%0d sat=%0d", checked, bus_done, sat_count);
    end else begin
      $display("TB_DPD FAIL errors=%0d checked=%0d of %0d", errors, checked, expect_checked);
    end
    $finish;
  end

endmodule
