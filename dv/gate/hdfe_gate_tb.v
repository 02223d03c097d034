`timescale 1ps / 1ps
`include "hdfe_defs.vh"

module hdfe_gate_tb;

  parameter integer NUM_ANT = 1;
  parameter integer NUM_LUT = 8;
  parameter integer NUM_COEF = 24;
  parameter integer NUM_LANES = 4;
  parameter integer AXI_ID_W = 4;
  parameter integer RESET_CYCLES = 16;
  parameter integer STREAM_CYCLES = 3000;
  parameter integer HALF_PERIOD = 1356;

  localparam [`HDFE_AXI_ADDR_W-1:0] PULSE_BANK1 = `HDFE_WIN_PULSE_BASE + `HDFE_WIN_PULSE_BANK;
  localparam [31:0] BUILD_VALUE = NUM_ANT | (NUM_LUT << 8) | (NUM_COEF << 16) | (NUM_LANES << 24);

  reg                               clk;
  reg                               rst_n;
  reg  [NUM_ANT*`HDFE_CPLX_W-1:0]   s_axis_tx_tdata;
  reg  [             NUM_ANT-1:0]   s_axis_tx_tuser;
  reg  [             NUM_ANT-1:0]   s_axis_tx_tvalid;
  wire [             NUM_ANT-1:0]   s_axis_tx_tready;
  wire [ NUM_ANT*`HDFE_DAC_W-1:0]   m_axis_dac_tdata;
  wire [             NUM_ANT-1:0]   m_axis_dac_tvalid;
  reg  [             NUM_ANT-1:0]   m_axis_dac_tready;
  reg  [         `HDFE_OBS_W-1:0]   s_axis_obs_tdata;
  reg                               s_axis_obs_tvalid;
  wire                              s_axis_obs_tready;
  wire [                     1:0]   obs_ant_sel;
  wire                              obs_settle;
  reg  [    `HDFE_APB_ADDR_W-1:0]   s_apb_paddr;
  reg                               s_apb_psel;
  reg                               s_apb_penable;
  reg                               s_apb_pwrite;
  reg  [    `HDFE_APB_DATA_W-1:0]   s_apb_pwdata;
  reg  [                     3:0]   s_apb_pstrb;
  reg  [                     2:0]   s_apb_pprot;
  wire                              s_apb_pready;
  wire [    `HDFE_APB_DATA_W-1:0]   s_apb_prdata;
  wire                              s_apb_pslverr;
  reg  [            AXI_ID_W-1:0]   s_axi_awid;
  reg  [    `HDFE_AXI_ADDR_W-1:0]   s_axi_awaddr;
  reg  [                     7:0]   s_axi_awlen;
  reg  [                     2:0]   s_axi_awsize;
  reg  [                     1:0]   s_axi_awburst;
  reg                               s_axi_awvalid;
  wire                              s_axi_awready;
  reg  [    `HDFE_AXI_DATA_W-1:0]   s_axi_wdata;
  reg  [    `HDFE_AXI_STRB_W-1:0]   s_axi_wstrb;
  reg                               s_axi_wlast;
  reg                               s_axi_wvalid;
  wire                              s_axi_wready;
  wire [            AXI_ID_W-1:0]   s_axi_bid;
  wire [                     1:0]   s_axi_bresp;
  wire                              s_axi_bvalid;
  reg                               s_axi_bready;
  reg  [            AXI_ID_W-1:0]   s_axi_arid;
  reg  [    `HDFE_AXI_ADDR_W-1:0]   s_axi_araddr;
  reg  [                     7:0]   s_axi_arlen;
  reg  [                     2:0]   s_axi_arsize;
  reg  [                     1:0]   s_axi_arburst;
  reg                               s_axi_arvalid;
  wire                              s_axi_arready;
  wire [            AXI_ID_W-1:0]   s_axi_rid;
  wire [    `HDFE_AXI_DATA_W-1:0]   s_axi_rdata;
  wire [                     1:0]   s_axi_rresp;
  wire                              s_axi_rlast;
  wire                              s_axi_rvalid;
  reg                               s_axi_rready;
  reg  [        `HDFE_TIME_W-1:0]   time_count;
  reg                               slot_strobe;
  wire                              irq;

`ifdef HDFE_GATE_RTL
  hdfe_top #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES),
      .AXI_ID_W (AXI_ID_W)
  ) u_dut (
`else
  hdfe_top u_dut (
`endif
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axis_tx_tdata  (s_axis_tx_tdata),
      .s_axis_tx_tuser  (s_axis_tx_tuser),
      .s_axis_tx_tvalid (s_axis_tx_tvalid),
      .s_axis_tx_tready (s_axis_tx_tready),
      .m_axis_dac_tdata (m_axis_dac_tdata),
      .m_axis_dac_tvalid(m_axis_dac_tvalid),
      .m_axis_dac_tready(m_axis_dac_tready),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(s_axis_obs_tready),
      .obs_ant_sel      (obs_ant_sel),
      .obs_settle       (obs_settle),
      .s_apb_paddr      (s_apb_paddr),
      .s_apb_psel       (s_apb_psel),
      .s_apb_penable    (s_apb_penable),
      .s_apb_pwrite     (s_apb_pwrite),
      .s_apb_pwdata     (s_apb_pwdata),
      .s_apb_pstrb      (s_apb_pstrb),
      .s_apb_pprot      (s_apb_pprot),
      .s_apb_pready     (s_apb_pready),
      .s_apb_prdata     (s_apb_prdata),
      .s_apb_pslverr    (s_apb_pslverr),
      .s_axi_awid       (s_axi_awid),
      .s_axi_awaddr     (s_axi_awaddr),
      .s_axi_awlen      (s_axi_awlen),
      .s_axi_awsize     (s_axi_awsize),
      .s_axi_awburst    (s_axi_awburst),
      .s_axi_awvalid    (s_axi_awvalid),
      .s_axi_awready    (s_axi_awready),
      .s_axi_wdata      (s_axi_wdata),
      .s_axi_wstrb      (s_axi_wstrb),
      .s_axi_wlast      (s_axi_wlast),
      .s_axi_wvalid     (s_axi_wvalid),
      .s_axi_wready     (s_axi_wready),
      .s_axi_bid        (s_axi_bid),
      .s_axi_bresp      (s_axi_bresp),
      .s_axi_bvalid     (s_axi_bvalid),
      .s_axi_bready     (s_axi_bready),
      .s_axi_arid       (s_axi_arid),
      .s_axi_araddr     (s_axi_araddr),
      .s_axi_arlen      (s_axi_arlen),
      .s_axi_arsize     (s_axi_arsize),
      .s_axi_arburst    (s_axi_arburst),
      .s_axi_arvalid    (s_axi_arvalid),
      .s_axi_arready    (s_axi_arready),
      .s_axi_rid        (s_axi_rid),
      .s_axi_rdata      (s_axi_rdata),
      .s_axi_rresp      (s_axi_rresp),
      .s_axi_rlast      (s_axi_rlast),
      .s_axi_rvalid     (s_axi_rvalid),
      .s_axi_rready     (s_axi_rready),
      .time_count       (time_count),
      .slot_strobe      (slot_strobe),
      .irq              (irq)
  );

  // control outputs
  wire [2*NUM_ANT+16:0] control = {
    s_axis_tx_tready,
    m_axis_dac_tvalid,
    s_axis_obs_tready,
    obs_ant_sel,
    obs_settle,
    s_apb_pready,
    s_apb_pslverr,
    s_axi_awready,
    s_axi_wready,
    s_axi_bresp,
    s_axi_bvalid,
    s_axi_arready,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rvalid,
    irq
  };

  integer errors;
  integer cycle;
  integer checking;
  integer trace;
  integer dac_beats;
  reg     [             NUM_ANT-1:0] tx_fire;
  reg     [                    31:0] lfsr;
  reg     [                    31:0] read_data;
  reg     [                     1:0] response;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // The testbench drives and samples on the falling edge, so zero-delay
  // cells and testbench processes never race at the rising edge.
  always @(negedge clk) begin
    cycle <= cycle + 1;
    time_count <= time_count + 1;
    slot_strobe <= (time_count[7:0] == 8'hff);
  end

  initial begin
    #(2 * HALF_PERIOD * (STREAM_CYCLES + 5000));
    $display("FAIL time-out at cycle %0d", cycle);
    $finish;
  end

  // every control output known from the last cycle of reset on
  always @(negedge clk) begin
    if (checking && ^control === 1'bx) begin
      $display("FAIL cycle %0d: control outputs unknown %b", cycle, control);
      errors = errors + 1;
    end
  end

  // trace of every output for comparison with the RTL
  always @(negedge clk) begin
    if (checking) begin
      $fdisplay(trace, "%0d %b %h %h %h %h %h", cycle, control, m_axis_dac_tdata, s_apb_prdata,
                s_axi_bid, s_axi_rid, s_axi_rdata);
    end
  end

  always @(negedge clk) begin
    if (checking && (m_axis_dac_tvalid & m_axis_dac_tready) != 0) begin
      dac_beats = dac_beats + 1;
    end
  end

`ifdef HDFE_GATE_RTL
`ifdef HDFE_GATE_XCHECK
  // An idle CFR generator multiplies its excess register, which only a peak
  // loads, by a zero tap. The product is zero in hardware but unknown in RTL
  // simulation, and it reaches every DAC sample. Those registers get a known
  // power-up value here, so that an unknown from any other cause fails.
  genvar power_ant;
  genvar power_gen;
  generate
    for (power_ant = 0; power_ant < NUM_ANT; power_ant = power_ant + 1) begin : g_power_ant
      for (power_gen = 0; power_gen < `HDFE_CFR_GENS; power_gen = power_gen + 1) begin : g_gen
        integer seed;
        initial begin
          seed = 1 + power_ant * `HDFE_CFR_GENS + power_gen;
          u_dut.g_ant[power_ant].u_path.u_cfr1.gen_pulse[power_gen].u_gen.excess_i_reg =
              $random(seed);
          u_dut.g_ant[power_ant].u_path.u_cfr1.gen_pulse[power_gen].u_gen.excess_q_reg =
              $random(seed);
          u_dut.g_ant[power_ant].u_path.u_cfr2.gen_pulse[power_gen].u_gen.excess_i_reg =
              $random(seed);
          u_dut.g_ant[power_ant].u_path.u_cfr2.gen_pulse[power_gen].u_gen.excess_q_reg =
              $random(seed);
        end
      end
    end
  endgenerate

  // every valid DAC sample known
  always @(negedge clk) begin : dac_known
    integer ant;
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
      if (checking && m_axis_dac_tvalid[ant] === 1'b1 &&
          ^m_axis_dac_tdata[ant*`HDFE_DAC_W+:`HDFE_DAC_W] === 1'bx) begin
        $display("FAIL cycle %0d: DAC data of antenna %0d unknown while valid %h", cycle, ant,
                 m_axis_dac_tdata[ant*`HDFE_DAC_W+:`HDFE_DAC_W]);
        errors = errors + 1;
      end
    end
  end
`endif
`endif

  // one INCR burst of 16-byte beats, word k of the burst holding pattern + k
  task axi_write;
    input [`HDFE_AXI_ADDR_W-1:0] address;
    input integer beats;
    input [31:0] pattern;
    output [1:0] response;
    integer beat;
    integer word;
    begin
      @(negedge clk);
      s_axi_awaddr  = address;
      s_axi_awlen   = beats - 1;
      s_axi_awsize  = 3'd4;
      s_axi_awburst = 2'b01;
      s_axi_awvalid = 1'b1;
      while (s_axi_awready !== 1'b1) @(negedge clk);
      @(negedge clk);
      s_axi_awvalid = 1'b0;
      for (beat = 0; beat < beats; beat = beat + 1) begin
        for (word = 0; word < 4; word = word + 1) begin
          s_axi_wdata[32*word+:32] = pattern + 4 * beat + word;
        end
        s_axi_wstrb  = {`HDFE_AXI_STRB_W{1'b1}};
        s_axi_wlast  = (beat == beats - 1);
        s_axi_wvalid = 1'b1;
        while (s_axi_wready !== 1'b1) @(negedge clk);
        @(negedge clk);
      end
      s_axi_wvalid = 1'b0;
      s_axi_wlast  = 1'b0;
      while (s_axi_bvalid !== 1'b1) @(negedge clk);
      response = s_axi_bresp;
      @(negedge clk);
    end
  endtask

  task axi_read_check;
    input [`HDFE_AXI_ADDR_W-1:0] address;
    input integer beats;
    input [31:0] pattern;
    integer beat;
    integer word;
    begin
      @(negedge clk);
      s_axi_araddr  = address;
      s_axi_arlen   = beats - 1;
      s_axi_arsize  = 3'd4;
      s_axi_arburst = 2'b01;
      s_axi_arvalid = 1'b1;
      while (s_axi_arready !== 1'b1) @(negedge clk);
      @(negedge clk);
      s_axi_arvalid = 1'b0;
      beat = 0;
      while (beat < beats) begin
        if (s_axi_rvalid === 1'b1) begin
          if (s_axi_rresp !== `HDFE_AXI_RESP_OKAY || s_axi_rlast !== (beat == beats - 1)) begin
            $display("FAIL read beat %0d of %h: response %b last %b", beat, address, s_axi_rresp,
                     s_axi_rlast);
            errors = errors + 1;
          end
          for (word = 0; word < 4; word = word + 1) begin
            if (s_axi_rdata[32*word+:32] !== pattern + 4 * beat + word) begin
              $display("FAIL read beat %0d of %h: word %0d is %h", beat, address, word,
                       s_axi_rdata[32*word+:32]);
              errors = errors + 1;
            end
          end
          beat = beat + 1;
        end
        @(negedge clk);
      end
    end
  endtask

  // input samples, a quarter of full scale on each rail
  always @(negedge clk) begin : tx_source
    integer ant;
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin
      if (tx_fire[ant]) begin
        lfsr = {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
        s_axis_tx_tdata[ant*`HDFE_CPLX_W+:`HDFE_CPLX_W] = {
          {2{lfsr[31]}}, lfsr[30:17], {2{lfsr[15]}}, lfsr[14:1]
        };
      end
    end
    tx_fire = s_axis_tx_tvalid & s_axis_tx_tready;
  end

  task apb_read;
    input [`HDFE_APB_ADDR_W-1:0] address;
    output [31:0] data;
    begin
      @(negedge clk);
      s_apb_paddr   = address;
      s_apb_psel    = 1'b1;
      s_apb_penable = 1'b0;
      s_apb_pwrite  = 1'b0;
      @(negedge clk);
      s_apb_penable = 1'b1;
      @(negedge clk);
      while (s_apb_pready !== 1'b1) @(negedge clk);
      data = s_apb_prdata;
      s_apb_psel    = 1'b0;
      s_apb_penable = 1'b0;
    end
  endtask

  task expect_read;
    input [`HDFE_APB_ADDR_W-1:0] address;
    input [31:0] expected;
    begin
      apb_read(address, read_data);
      if (read_data !== expected) begin
        $display("FAIL read of %h returned %h, expected %h", address, read_data, expected);
        errors = errors + 1;
      end
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    checking = 0;
    dac_beats = 0;
    tx_fire = 0;
    lfsr = 32'h1234_5678;
    trace = $fopen("trace.txt", "w");

    rst_n = 1'b0;
    s_axis_tx_tdata = 0;
    s_axis_tx_tuser = 0;
    s_axis_tx_tvalid = 0;
    m_axis_dac_tready = 0;
    s_axis_obs_tdata = 0;
    s_axis_obs_tvalid = 0;
    s_apb_paddr = 0;
    s_apb_psel = 0;
    s_apb_penable = 0;
    s_apb_pwrite = 0;
    s_apb_pwdata = 0;
    s_apb_pstrb = 0;
    s_apb_pprot = 0;
    s_axi_awid = 0;
    s_axi_awaddr = 0;
    s_axi_awlen = 0;
    s_axi_awsize = 0;
    s_axi_awburst = 0;
    s_axi_awvalid = 0;
    s_axi_wdata = 0;
    s_axi_wstrb = 0;
    s_axi_wlast = 0;
    s_axi_wvalid = 0;
    s_axi_bready = 1;
    s_axi_arid = 0;
    s_axi_araddr = 0;
    s_axi_arlen = 0;
    s_axi_arsize = 0;
    s_axi_arburst = 0;
    s_axi_arvalid = 0;
    s_axi_rready = 1;
    time_count = 0;
    slot_strobe = 0;

    repeat (RESET_CYCLES) @(negedge clk);
    checking = 1;
    rst_n = 1'b1;

    // registers
    expect_read(`HDFE_REG_ID, `HDFE_ID_VALUE);
    expect_read(`HDFE_REG_BUILD, BUILD_VALUE);
    apb_read(`HDFE_REG_IRQ_STATUS, read_data);
    apb_read(`HDFE_REG_OBS_STATUS, read_data);
    apb_read(`HDFE_REG_ENG_STATUS, read_data);
    apb_read(`HDFE_REG_ANT_BASE + `HDFE_ANT_COMMIT_STAT, read_data);

    // pulse bank 1 of both CFR stages, which no group selects after reset
    axi_write(PULSE_BANK1, 64, 32'h0001_0000, response);
    if (response !== `HDFE_AXI_RESP_OKAY) begin
      $display("FAIL pulse write response %b", response);
      errors = errors + 1;
    end
    axi_write(PULSE_BANK1 + `HDFE_WIN_PULSE_STAGE, 64, 32'h0002_0000, response);
    axi_read_check(PULSE_BANK1, 64, 32'h0001_0000);
    axi_read_check(PULSE_BANK1 + `HDFE_WIN_PULSE_STAGE, 64, 32'h0002_0000);

    // samples through the path
    @(negedge clk);
    m_axis_dac_tready = {NUM_ANT{1'b1}};
    s_axis_tx_tvalid  = {NUM_ANT{1'b1}};
    repeat (STREAM_CYCLES) @(negedge clk);
    s_axis_tx_tvalid = 0;
    repeat (200) @(negedge clk);

    if (dac_beats == 0) begin
      $display("FAIL no DAC beats");
      errors = errors + 1;
    end
    checking = 0;
    $fclose(trace);
    if (errors == 0) begin
      $display("PASS %0d cycles, %0d DAC beats", cycle, dac_beats);
    end else begin
      $display("FAIL %0d errors", errors);
    end
    $finish;
  end

endmodule
