`include "hdfe_defs.vh"

module hdfe_top #(
    parameter integer NUM_ANT   = 4,
    parameter integer NUM_LUT   = 12,
    parameter integer NUM_COEF  = 40,
    parameter integer NUM_LANES = 64,
    parameter integer AXI_ID_W  = 4
) (
    input  wire                            clk,
    input  wire                            rst_n,
    input  wire [NUM_ANT*`HDFE_CPLX_W-1:0] s_axis_tx_tdata,
    input  wire [             NUM_ANT-1:0] s_axis_tx_tuser,
    input  wire [             NUM_ANT-1:0] s_axis_tx_tvalid,
    output wire [             NUM_ANT-1:0] s_axis_tx_tready,
    output wire [ NUM_ANT*`HDFE_DAC_W-1:0] m_axis_dac_tdata,
    output wire [             NUM_ANT-1:0] m_axis_dac_tvalid,
    input  wire [             NUM_ANT-1:0] m_axis_dac_tready,
    input  wire [         `HDFE_OBS_W-1:0] s_axis_obs_tdata,
    input  wire                            s_axis_obs_tvalid,
    output wire                            s_axis_obs_tready,
    output wire [                     1:0] obs_ant_sel,
    output wire                            obs_settle,
    input  wire [    `HDFE_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire                            s_apb_psel,
    input  wire                            s_apb_penable,
    input  wire                            s_apb_pwrite,
    input  wire [    `HDFE_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                     3:0] s_apb_pstrb,
    input  wire [                     2:0] s_apb_pprot,
    output wire                            s_apb_pready,
    output wire [    `HDFE_APB_DATA_W-1:0] s_apb_prdata,
    output wire                            s_apb_pslverr,
    input  wire [            AXI_ID_W-1:0] s_axi_awid,
    input  wire [    `HDFE_AXI_ADDR_W-1:0] s_axi_awaddr,
    input  wire [                     7:0] s_axi_awlen,
    input  wire [                     2:0] s_axi_awsize,
    input  wire [                     1:0] s_axi_awburst,
    input  wire                            s_axi_awvalid,
    output wire                            s_axi_awready,
    input  wire [    `HDFE_AXI_DATA_W-1:0] s_axi_wdata,
    input  wire [    `HDFE_AXI_STRB_W-1:0] s_axi_wstrb,
    input  wire                            s_axi_wlast,
    input  wire                            s_axi_wvalid,
    output wire                            s_axi_wready,
    output wire [            AXI_ID_W-1:0] s_axi_bid,
    output wire [                     1:0] s_axi_bresp,
    output wire                            s_axi_bvalid,
    input  wire                            s_axi_bready,
    input  wire [            AXI_ID_W-1:0] s_axi_arid,
    input  wire [    `HDFE_AXI_ADDR_W-1:0] s_axi_araddr,
    input  wire [                     7:0] s_axi_arlen,
    input  wire [                     2:0] s_axi_arsize,
    input  wire [                     1:0] s_axi_arburst,
    input  wire                            s_axi_arvalid,
    output wire                            s_axi_arready,
    output wire [            AXI_ID_W-1:0] s_axi_rid,
    output wire [    `HDFE_AXI_DATA_W-1:0] s_axi_rdata,
    output wire [                     1:0] s_axi_rresp,
    output wire                            s_axi_rlast,
    output wire                            s_axi_rvalid,
    input  wire                            s_axi_rready,
    input  wire [        `HDFE_TIME_W-1:0] time_count,
    input  wire                            slot_strobe,
    output wire                            irq
);

  localparam integer NUM_TGT = 2 * NUM_ANT + 2;
  localparam integer TGT_CAP = 0;
  localparam integer TGT_PULSE = 1;
  localparam integer TGT_LUT = 1 + NUM_ANT;
  localparam integer TGT_MAT = 1 + 2 * NUM_ANT;
  localparam integer CAP_ADDR_W = 3 * `HDFE_CAP_RD_W;
  localparam integer CAP_DATA_W = 3 * `HDFE_CAP_MACRO_W;
  localparam integer CNT_W = `HDFE_ANT_COUNTERS * 32;

  // soft resets
  wire [NUM_ANT-1:0] soft_path_rst;
  wire               soft_engine_rst;
  reg  [NUM_ANT-1:0] path_rst_n_reg;
  reg                engine_rst_n_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      path_rst_n_reg   <= {NUM_ANT{1'b0}};
      engine_rst_n_reg <= 1'b1;
    end else begin
      path_rst_n_reg   <= ~soft_path_rst;
      engine_rst_n_reg <= !soft_engine_rst;
    end
  end

  // The hardware reset reaches every unit directly, so the ports are quiet
  // from the first cycle of reset, before the registered copies settle. The
  // engine copy resets high, so the engine leaves reset with rst_n and the
  // observation tready stays low for one cycle only after rst_n rises.
  wire [NUM_ANT-1:0] path_rst_n;
  wire               engine_rst_n;
  wire [NUM_ANT-1:0] path_tready;
  wire [NUM_ANT-1:0] path_tvalid;
  wire               obs_tready;

  assign path_rst_n        = path_rst_n_reg & {NUM_ANT{rst_n}};
  assign engine_rst_n      = engine_rst_n_reg & rst_n;
  assign s_axis_tx_tready  = path_tready & path_rst_n;
  assign m_axis_dac_tvalid = path_tvalid & path_rst_n;
  assign s_axis_obs_tready = obs_tready & engine_rst_n;

  // register file and commit engine signals
  wire [  NUM_ANT*`HDFE_GRP_W-1:0] act_grp;
  wire [              NUM_ANT-1:0] req_valid;
  wire [ NUM_ANT*`HDFE_MODE_W-1:0] req_mode;
  wire [              NUM_ANT-1:0] req_flip;
  wire [ NUM_ANT*`HDFE_TIME_W-1:0] req_tag;
  wire [              NUM_ANT-1:0] req_cancel;
  wire [              NUM_ANT-1:0] sw_busy;
  wire [              NUM_ANT-1:0] eng_owner;
  wire [              NUM_ANT-1:0] land_copy;
  wire [           NUM_ANT*32-1:0] commit_status;
  wire [           NUM_ANT*32-1:0] epoch;
  wire [              NUM_ANT-1:0] ev_reject;
  wire [              NUM_ANT-1:0] ev_flipref;
  wire [              NUM_ANT-1:0] ev_landed;
  wire [              NUM_ANT-1:0] adapt_en;
  wire [           NUM_ANT*32-1:0] obs_ant_ctrl;
  wire [        NUM_ANT*CNT_W-1:0] counters;
  wire [              NUM_ANT-1:0] act_bank;
  wire [              NUM_ANT-1:0] accept;
  wire [              NUM_ANT-1:0] accept_sos;
  wire [              NUM_ANT-1:0] land_tok;
  wire [              NUM_ANT-1:0] land_flip;
  wire [              NUM_ANT-1:0] exit_tok;
  wire [              NUM_ANT-1:0] exit_flip;
  wire [              NUM_ANT-1:0] tok_busy;
  wire [              NUM_ANT-1:0] lut_busy;

  // engine flip slot
  wire [              NUM_ANT-1:0] eng_flip_req;
  wire [           NUM_ANT*32-1:0] eng_flip_epoch;
  wire [              NUM_ANT-1:0] eng_flip_bank;
  wire [              NUM_ANT-1:0] eng_flip_done;
  wire [              NUM_ANT-1:0] eng_flip_refused;
  wire [              NUM_ANT-1:0] sw_flip_busy;

  // lut builder requests, one port per antenna
  wire [                 NUM_ANT-1:0] bld_req_valid;
  wire [                 NUM_ANT-1:0] bld_req_ready;
  wire                                bld_req_write;
  wire [                         8:0] bld_req_addr;
  wire [        `HDFE_AXI_DATA_W-1:0] bld_req_wdata;
  wire [                 NUM_ANT-1:0] bld_rsp_valid;
  wire [NUM_ANT*`HDFE_AXI_DATA_W-1:0] bld_rsp_rdata;
  wire [                 NUM_ANT-1:0] bld_rsp_err;
  wire [                 NUM_ANT-1:0] bld_work_bank;

  // observation signals
  wire [                     31:0] obs_ctrl;
  wire                             obs_single;
  wire [              NUM_ANT-1:0] label_lost;
  wire                             ev_label_lost;
  wire [                     15:0] obs_settle_cycles;
  wire [                      5:0] tdd_slots;
  wire [         `HDFE_TIME_W-1:0] tdd_t0;
  wire [`HDFE_DL_SLOTS*`HDFE_SYMBOLS_PER_SLOT-1:0] dl_pattern;
  wire [                     31:0] obs_status;
  wire [                     31:0] cap_tag;
  wire [         `HDFE_TIME_W-1:0] cap_time;
  wire [       `HDFE_REASON_W-1:0] cap_reason;
  wire [                     31:0] cap_done_count;
  wire [                     31:0] cap_discard_count;
  wire                             ev_cap_done;
  wire                             ev_cap_discard;
  wire [  NUM_ANT*`HDFE_DAC_W-1:0] cap_x;
  wire [  NUM_ANT*`HDFE_DAC_W-1:0] cap_u;
  wire [   NUM_ANT*`HDFE_SB_W-1:0] cap_sb;
  wire [              NUM_ANT-1:0] cap_valid;
  wire [              NUM_ANT-1:0] out_quiet;
  wire [                      1:0] sched_ant_sel;
  wire                             sched_settling;
  wire                             sched_armed;
  wire                             sched_sym_dl;
  wire                             sched_sym_other;
  wire                             sched_aligned;
  wire                             capture_start;
  wire                             capture_end;
  wire                             capture_done;
  wire                             buffer_full;

  // adaptation engine signals
  wire                             eng_reg_sel;
  wire                             eng_reg_write;
  wire [                     15:0] eng_reg_addr;
  wire [                     31:0] eng_reg_wdata;
  wire [                     31:0] eng_reg_wmask;
  wire [                     31:0] eng_reg_rdata;
  wire                             eng_reg_mapped;
  wire                             eng_reg_wr_error;
  wire [                      3:0] ev_engine;
  wire [              NUM_ANT-1:0] eng_idle;
  wire [                      1:0] capture_ant;
  wire [                     31:0] capture_epoch;
  wire                             capture_bank;
  wire                             processing;
  wire                             cap_rd_en;
  wire [           CAP_ADDR_W-1:0] cap_rd_addr;
  wire [           CAP_DATA_W-1:0] cap_rd_data;

  // protection and statistics signals
  localparam integer CCDF_W = `HDFE_CCDF_BINS * `HDFE_POWER_W;
  localparam integer SNAP_W = `HDFE_METER_SNAP_W;
  wire [              NUM_ANT-1:0] ovp_clear;
  wire [              NUM_ANT-1:0] ovp_fault;
  wire [              NUM_ANT-1:0] ev_overpower;
  wire [           NUM_ANT*32-1:0] meter_len;
  wire [       NUM_ANT*CCDF_W-1:0] ccdf_thresh;
  wire [              NUM_ANT-1:0] meter_ready_clear;
  wire [              NUM_ANT-1:0] meter_overrun_clear;
  wire [              NUM_ANT-1:0] meter_ready;
  wire [              NUM_ANT-1:0] meter_overrun;
  wire [       NUM_ANT*SNAP_W-1:0] meter_snap;
  wire [              NUM_ANT-1:0] ev_meter;

  // window targets
  wire [                  NUM_TGT-1:0] tgt_req_valid;
  wire [                  NUM_TGT-1:0] tgt_req_ready;
  wire [                  NUM_TGT-1:0] tgt_req_write;
  wire [ NUM_TGT*`HDFE_TGT_ADDR_W-1:0] tgt_req_addr;
  wire [ NUM_TGT*`HDFE_AXI_DATA_W-1:0] tgt_req_wdata;
  wire [                NUM_TGT*4-1:0] tgt_req_wen;
  wire [                  NUM_TGT-1:0] tgt_rsp_valid;
  wire [ NUM_TGT*`HDFE_AXI_DATA_W-1:0] tgt_rsp_rdata;
  wire [                  NUM_TGT-1:0] tgt_rsp_err;

  // registers
  hdfe_apb_regs #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES)
  ) u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .time_count       (time_count),
      .soft_path_rst    (soft_path_rst),
      .soft_engine_rst  (soft_engine_rst),
      .act_grp          (act_grp),
      .req_valid        (req_valid),
      .req_mode         (req_mode),
      .req_flip         (req_flip),
      .req_tag          (req_tag),
      .req_cancel       (req_cancel),
      .sw_busy          (sw_busy),
      .eng_owner        (eng_owner),
      .lut_busy         (lut_busy),
      .land_copy        (land_copy),
      .commit_status    (commit_status),
      .epoch            (epoch),
      .ev_reject        (ev_reject),
      .ev_flipref       (ev_flipref),
      .ev_landed        (ev_landed),
      .adapt_en         (adapt_en),
      .obs_ant_ctrl     (obs_ant_ctrl),
      .counters         (counters),
      .obs_ctrl         (obs_ctrl),
      .obs_single       (obs_single),
      .ev_label_lost    (ev_label_lost),
      .obs_settle       (obs_settle_cycles),
      .tdd_slots        (tdd_slots),
      .tdd_t0           (tdd_t0),
      .dl_pattern       (dl_pattern),
      .obs_status       (obs_status),
      .cap_tag          (cap_tag),
      .cap_time         (cap_time),
      .cap_reason       (cap_reason),
      .cap_done_count   (cap_done_count),
      .cap_discard_count(cap_discard_count),
      .ev_cap_done      (ev_cap_done),
      .ev_cap_discard   (ev_cap_discard),
      .eng_reg_sel      (eng_reg_sel),
      .eng_reg_write    (eng_reg_write),
      .eng_reg_addr     (eng_reg_addr),
      .eng_reg_wdata    (eng_reg_wdata),
      .eng_reg_wmask    (eng_reg_wmask),
      .eng_reg_rdata    (eng_reg_rdata),
      .eng_reg_mapped   (eng_reg_mapped),
      .eng_reg_wr_error (eng_reg_wr_error),
      .ev_engine        (ev_engine),
      .ovp_clear          (ovp_clear),
      .ovp_fault          (ovp_fault),
      .ev_overpower       (ev_overpower),
      .meter_len          (meter_len),
      .ccdf_thresh        (ccdf_thresh),
      .meter_ready_clear  (meter_ready_clear),
      .meter_overrun_clear(meter_overrun_clear),
      .meter_ready        (meter_ready),
      .meter_overrun      (meter_overrun),
      .meter_snap         (meter_snap),
      .ev_meter           (ev_meter),
      .irq              (irq)
  );

  // memory window
  hdfe_axi_window #(
      .NUM_ANT   (NUM_ANT),
      .NUM_LUT   (NUM_LUT),
      .ID_W      (AXI_ID_W),
      .MAT_TARGET(1)
  ) u_window (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axi_awid     (s_axi_awid),
      .s_axi_awaddr   (s_axi_awaddr),
      .s_axi_awlen    (s_axi_awlen),
      .s_axi_awsize   (s_axi_awsize),
      .s_axi_awburst  (s_axi_awburst),
      .s_axi_awvalid  (s_axi_awvalid),
      .s_axi_awready  (s_axi_awready),
      .s_axi_wdata    (s_axi_wdata),
      .s_axi_wstrb    (s_axi_wstrb),
      .s_axi_wlast    (s_axi_wlast),
      .s_axi_wvalid   (s_axi_wvalid),
      .s_axi_wready   (s_axi_wready),
      .s_axi_bid      (s_axi_bid),
      .s_axi_bresp    (s_axi_bresp),
      .s_axi_bvalid   (s_axi_bvalid),
      .s_axi_bready   (s_axi_bready),
      .s_axi_arid     (s_axi_arid),
      .s_axi_araddr   (s_axi_araddr),
      .s_axi_arlen    (s_axi_arlen),
      .s_axi_arsize   (s_axi_arsize),
      .s_axi_arburst  (s_axi_arburst),
      .s_axi_arvalid  (s_axi_arvalid),
      .s_axi_arready  (s_axi_arready),
      .s_axi_rid      (s_axi_rid),
      .s_axi_rdata    (s_axi_rdata),
      .s_axi_rresp    (s_axi_rresp),
      .s_axi_rlast    (s_axi_rlast),
      .s_axi_rvalid   (s_axi_rvalid),
      .s_axi_rready   (s_axi_rready),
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

  // per-antenna commit engine and transmit path
  genvar ant;
  generate
    for (ant = 0; ant < NUM_ANT; ant = ant + 1) begin : g_ant
      localparam integer PULSE = TGT_PULSE + ant;
      localparam integer LUT = TGT_LUT + ant;

      hdfe_commit_engine u_commit (
          .clk             (clk),
          .rst_n           (rst_n),
          .path_rst_n      (path_rst_n[ant]),
          .time_count      (time_count),
          .req_valid       (req_valid[ant]),
          .req_mode        (req_mode[ant*`HDFE_MODE_W+:`HDFE_MODE_W]),
          .req_flip        (req_flip[ant]),
          .req_tag         (req_tag[ant*`HDFE_TIME_W+:`HDFE_TIME_W]),
          .req_cancel      (req_cancel[ant]),
          .adapt_en_req    (adapt_en[ant]),
          .eng_idle        (eng_idle[ant]),
          .eng_flip_req    (eng_flip_req[ant]),
          .eng_flip_epoch  (eng_flip_epoch[ant*32+:32]),
          .eng_flip_bank   (eng_flip_bank[ant]),
          .eng_flip_done   (eng_flip_done[ant]),
          .eng_flip_refused(eng_flip_refused[ant]),
          .accept          (accept[ant]),
          .accept_sos      (accept_sos[ant]),
          .land_tok        (land_tok[ant]),
          .land_flip       (land_flip[ant]),
          .exit_tok        (exit_tok[ant]),
          .exit_flip       (exit_flip[ant]),
          .land_copy       (land_copy[ant]),
          .lut_busy        (lut_busy[ant]),
          .act_bank        (act_bank[ant]),
          .eng_owner       (eng_owner[ant]),
          .sw_busy         (sw_busy[ant]),
          .sw_flip_busy    (sw_flip_busy[ant]),
          .epoch           (epoch[ant*32+:32]),
          .commit_status   (commit_status[ant*32+:32]),
          .ev_reject       (ev_reject[ant]),
          .ev_landed       (ev_landed[ant]),
          .ev_flipref      (ev_flipref[ant])
      );

      hdfe_tx_path #(
          .NUM_LUT(NUM_LUT)
      ) u_path (
          .clk              (clk),
          .hw_rst_n         (rst_n),
          .rst_n            (path_rst_n[ant]),
          .s_axis_tdata     (s_axis_tx_tdata[ant*`HDFE_CPLX_W+:`HDFE_CPLX_W]),
          .s_axis_tuser     (s_axis_tx_tuser[ant]),
          .s_axis_tvalid    (s_axis_tx_tvalid[ant]),
          .s_axis_tready    (path_tready[ant]),
          .m_axis_tdata     (m_axis_dac_tdata[ant*`HDFE_DAC_W+:`HDFE_DAC_W]),
          .m_axis_tvalid    (path_tvalid[ant]),
          .m_axis_tready    (m_axis_dac_tready[ant]),
          .slot_strobe      (slot_strobe),
          .act_grp          (act_grp[ant*`HDFE_GRP_W+:`HDFE_GRP_W]),
          .act_bank         (act_bank[ant]),
          .eng_owner        (eng_owner[ant]),
          .accept           (accept[ant]),
          .accept_sos       (accept_sos[ant]),
          .land_tok         (land_tok[ant]),
          .land_flip        (land_flip[ant]),
          .exit_tok         (exit_tok[ant]),
          .exit_flip        (exit_flip[ant]),
          .tok_busy         (tok_busy[ant]),
          .sw_flip_busy     (sw_flip_busy[ant]),
          .lut_busy         (lut_busy[ant]),
          .s_pulse_req_valid(tgt_req_valid[PULSE]),
          .s_pulse_req_ready(tgt_req_ready[PULSE]),
          .s_pulse_req_write(tgt_req_write[PULSE]),
          .s_pulse_req_addr (tgt_req_addr[PULSE*`HDFE_TGT_ADDR_W+:8]),
          .s_pulse_req_wdata(tgt_req_wdata[PULSE*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
          .s_pulse_req_wen  (tgt_req_wen[PULSE*4+:4]),
          .s_pulse_rsp_valid(tgt_rsp_valid[PULSE]),
          .s_pulse_rsp_rdata(tgt_rsp_rdata[PULSE*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
          .s_pulse_rsp_err  (tgt_rsp_err[PULSE]),
          .s_lut_req_valid  (tgt_req_valid[LUT]),
          .s_lut_req_ready  (tgt_req_ready[LUT]),
          .s_lut_req_write  (tgt_req_write[LUT]),
          .s_lut_req_addr   (tgt_req_addr[LUT*`HDFE_TGT_ADDR_W+:9]),
          .s_lut_req_wdata  (tgt_req_wdata[LUT*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
          .s_lut_req_wen    (tgt_req_wen[LUT*4+:4]),
          .s_lut_rsp_valid  (tgt_rsp_valid[LUT]),
          .s_lut_rsp_rdata  (tgt_rsp_rdata[LUT*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
          .s_lut_rsp_err    (tgt_rsp_err[LUT]),
          .s_bld_req_valid  (bld_req_valid[ant]),
          .s_bld_req_ready  (bld_req_ready[ant]),
          .s_bld_req_write  (bld_req_write),
          .s_bld_req_addr   (bld_req_addr),
          .s_bld_req_wdata  (bld_req_wdata),
          .s_bld_rsp_valid  (bld_rsp_valid[ant]),
          .s_bld_rsp_rdata  (bld_rsp_rdata[ant*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
          .s_bld_rsp_err    (bld_rsp_err[ant]),
          .bld_work_bank    (bld_work_bank[ant]),
          .cap_x            (cap_x[ant*`HDFE_DAC_W+:`HDFE_DAC_W]),
          .cap_u            (cap_u[ant*`HDFE_DAC_W+:`HDFE_DAC_W]),
          .cap_sb           (cap_sb[ant*`HDFE_SB_W+:`HDFE_SB_W]),
          .cap_valid        (cap_valid[ant]),
          .out_quiet        (out_quiet[ant]),
          .counters         (counters[ant*CNT_W+:CNT_W]),
          .ovp_clear          (ovp_clear[ant]),
          .ovp_fault          (ovp_fault[ant]),
          .ev_overpower       (ev_overpower[ant]),
          .meter_len          (meter_len[ant*32+:32]),
          .ccdf_thresh        (ccdf_thresh[ant*CCDF_W+:CCDF_W]),
          .meter_ready_clear  (meter_ready_clear[ant]),
          .meter_overrun_clear(meter_overrun_clear[ant]),
          .meter_ready        (meter_ready[ant]),
          .meter_overrun      (meter_overrun[ant]),
          .meter_snap         (meter_snap[ant*SNAP_W+:SNAP_W]),
          .ev_meter           (ev_meter[ant])
      );
    end
  endgenerate

  // observation
  hdfe_obs_sched #(
      .NUM_ANT(NUM_ANT)
  ) u_obs_sched (
      .clk          (clk),
      .rst_n        (engine_rst_n),
      .hw_rst_n     (rst_n),
      .time_count   (time_count),
      .slot_strobe  (slot_strobe),
      .obs_ctrl     (obs_ctrl),
      .obs_single   (obs_single),
      .obs_settle   (obs_settle_cycles),
      .tdd_slots    (tdd_slots),
      .tdd_t0       (tdd_t0),
      .dl_pattern   (dl_pattern),
      .obs_ant_ctrl (obs_ant_ctrl),
      .cap_sb       (cap_sb),
      .cap_valid    (cap_valid),
      .accept_sos   (accept_sos),
      .out_quiet    (out_quiet),
      .path_rst_n   (path_rst_n),
      .capture_start(capture_start),
      .capture_end  (capture_end),
      .capture_done (capture_done),
      .buffer_full  (buffer_full),
      .ant_sel      (sched_ant_sel),
      .settling     (sched_settling),
      .armed        (sched_armed),
      .sym_dl       (sched_sym_dl),
      .sym_other    (sched_sym_other),
      .aligned      (sched_aligned),
      .label_lost   (label_lost),
      .ev_label_lost(ev_label_lost)
  );

  hdfe_obs_capture #(
      .NUM_ANT(NUM_ANT)
  ) u_obs_capture (
      .clk              (clk),
      .rst_n            (engine_rst_n),
      .hw_rst_n         (rst_n),
      .time_count       (time_count),
      .obs_ctrl         (obs_ctrl),
      .obs_ant_ctrl     (obs_ant_ctrl),
      .cap_x            (cap_x),
      .cap_u            (cap_u),
      .cap_valid        (cap_valid),
      .out_quiet        (out_quiet),
      .path_rst_n       (path_rst_n),
      .tok_busy         (tok_busy),
      .epoch            (epoch),
      .act_bank         (act_bank),
      .s_axis_obs_tdata (s_axis_obs_tdata),
      .s_axis_obs_tvalid(s_axis_obs_tvalid),
      .s_axis_obs_tready(obs_tready),
      .ant_sel          (sched_ant_sel),
      .settling         (sched_settling),
      .armed            (sched_armed),
      .sym_dl           (sched_sym_dl),
      .sym_other        (sched_sym_other),
      .aligned          (sched_aligned),
      .label_lost       (label_lost),
      .capture_start    (capture_start),
      .capture_end      (capture_end),
      .capture_done     (capture_done),
      .buffer_full      (buffer_full),
      .capture_ant      (capture_ant),
      .capture_epoch    (capture_epoch),
      .capture_bank     (capture_bank),
      .processing       (processing),
      .cap_rd_en        (cap_rd_en),
      .cap_rd_addr      (cap_rd_addr),
      .cap_rd_data      (cap_rd_data),
      .obs_ant_sel      (obs_ant_sel),
      .obs_settle       (obs_settle),
      .obs_status       (obs_status),
      .cap_tag          (cap_tag),
      .cap_time         (cap_time),
      .cap_reason       (cap_reason),
      .cap_done_count   (cap_done_count),
      .cap_discard_count(cap_discard_count),
      .ev_cap_done      (ev_cap_done),
      .ev_cap_discard   (ev_cap_discard),
      .s_cap_req_valid  (tgt_req_valid[TGT_CAP]),
      .s_cap_req_ready  (tgt_req_ready[TGT_CAP]),
      .s_cap_req_write  (tgt_req_write[TGT_CAP]),
      .s_cap_req_addr   (tgt_req_addr[TGT_CAP*`HDFE_TGT_ADDR_W+:`HDFE_TGT_ADDR_W]),
      .s_cap_req_wdata  (tgt_req_wdata[TGT_CAP*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
      .s_cap_req_wen    (tgt_req_wen[TGT_CAP*4+:4]),
      .s_cap_rsp_valid  (tgt_rsp_valid[TGT_CAP]),
      .s_cap_rsp_rdata  (tgt_rsp_rdata[TGT_CAP*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
      .s_cap_rsp_err    (tgt_rsp_err[TGT_CAP])
  );

  // adaptation engine
  hdfe_adapt_engine #(
      .NUM_ANT  (NUM_ANT),
      .NUM_LUT  (NUM_LUT),
      .NUM_COEF (NUM_COEF),
      .NUM_LANES(NUM_LANES)
  ) u_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_rst_n       (engine_rst_n),
      .path_rst_n      (path_rst_n),
      .adapt_en        (adapt_en),
      .eng_owner       (eng_owner),
      .act_grp         (act_grp),
      .epoch           (epoch),
      .act_bank        (act_bank),
      .capture_done    (capture_done),
      .capture_ant     (capture_ant),
      .capture_epoch   (capture_epoch),
      .capture_bank    (capture_bank),
      .processing      (processing),
      .cap_rd_en       (cap_rd_en),
      .cap_rd_addr     (cap_rd_addr),
      .cap_rd_data     (cap_rd_data),
      .reg_sel         (eng_reg_sel),
      .reg_write       (eng_reg_write),
      .reg_addr        (eng_reg_addr),
      .reg_wdata       (eng_reg_wdata),
      .reg_wmask       (eng_reg_wmask),
      .reg_rdata       (eng_reg_rdata),
      .reg_mapped      (eng_reg_mapped),
      .reg_wr_error    (eng_reg_wr_error),
      .ev_engine       (ev_engine),
      .eng_idle        (eng_idle),
      .eng_flip_req    (eng_flip_req),
      .eng_flip_epoch  (eng_flip_epoch),
      .eng_flip_bank   (eng_flip_bank),
      .eng_flip_done   (eng_flip_done),
      .eng_flip_refused(eng_flip_refused),
      .bld_req_valid   (bld_req_valid),
      .bld_req_ready   (bld_req_ready),
      .bld_req_write   (bld_req_write),
      .bld_req_addr    (bld_req_addr),
      .bld_req_wdata   (bld_req_wdata),
      .bld_rsp_valid   (bld_rsp_valid),
      .bld_rsp_rdata   (bld_rsp_rdata),
      .bld_rsp_err     (bld_rsp_err),
      .bld_work_bank   (bld_work_bank),
      .s_mat_req_valid (tgt_req_valid[TGT_MAT]),
      .s_mat_req_ready (tgt_req_ready[TGT_MAT]),
      .s_mat_req_write (tgt_req_write[TGT_MAT]),
      .s_mat_req_addr  (tgt_req_addr[TGT_MAT*`HDFE_TGT_ADDR_W+:`HDFE_TGT_ADDR_W]),
      .s_mat_req_wdata (tgt_req_wdata[TGT_MAT*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
      .s_mat_req_wen   (tgt_req_wen[TGT_MAT*4+:4]),
      .s_mat_rsp_valid (tgt_rsp_valid[TGT_MAT]),
      .s_mat_rsp_rdata (tgt_rsp_rdata[TGT_MAT*`HDFE_AXI_DATA_W+:`HDFE_AXI_DATA_W]),
      .s_mat_rsp_err   (tgt_rsp_err[TGT_MAT])
  );

  // upper target address bits that the pulse and LUT ports do not decode
  wire unused_ok;

  assign unused_ok = &{1'b0, tgt_req_addr};

endmodule
