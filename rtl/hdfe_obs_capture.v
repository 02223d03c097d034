`include "hdfe_defs.vh"

module hdfe_obs_capture #(
    parameter NUM_ANT = 4,
    parameter EPOCH_W = 32
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           hw_rst_n,
    input  wire [       `HDFE_TIME_W-1:0] time_count,
    // only the hold bit of the register word is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                   31:0] obs_ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [         32*NUM_ANT-1:0] obs_ant_ctrl,
    input  wire [`HDFE_DAC_W*NUM_ANT-1:0] cap_x,
    input  wire [`HDFE_DAC_W*NUM_ANT-1:0] cap_u,
    input  wire [            NUM_ANT-1:0] cap_valid,
    input  wire [            NUM_ANT-1:0] out_quiet,
    input  wire [            NUM_ANT-1:0] path_rst_n,
    input  wire [            NUM_ANT-1:0] tok_busy,
    input  wire [         32*NUM_ANT-1:0] epoch,
    input  wire [            NUM_ANT-1:0] act_bank,
    input  wire [        `HDFE_OBS_W-1:0] s_axis_obs_tdata,
    input  wire                           s_axis_obs_tvalid,
    output wire                           s_axis_obs_tready,
    input  wire [                    1:0] ant_sel,
    input  wire                           settling,
    input  wire                           armed,
    input  wire                           sym_dl,
    input  wire                           sym_other,
    input  wire                           aligned,
    input  wire [            NUM_ANT-1:0] label_lost,
    output wire                           capture_start,
    output wire                           capture_end,
    output wire                           capture_done,
    output wire                           buffer_full,
    output wire [                    1:0] capture_ant,
    output wire [            EPOCH_W-1:0] capture_epoch,
    output wire                           capture_bank,
    input  wire                           processing,
    input  wire                           cap_rd_en,
    input  wire [   3*`HDFE_CAP_RD_W-1:0] cap_rd_addr,
    output wire [3*`HDFE_CAP_MACRO_W-1:0] cap_rd_data,
    output wire [                    1:0] obs_ant_sel,
    output wire                           obs_settle,
    output wire [                   31:0] obs_status,
    output wire [                   31:0] cap_tag,
    output wire [       `HDFE_TIME_W-1:0] cap_time,
    output wire [     `HDFE_REASON_W-1:0] cap_reason,
    output wire [                   31:0] cap_done_count,
    output wire [                   31:0] cap_discard_count,
    output wire                           ev_cap_done,
    output wire                           ev_cap_discard,
    input  wire                           s_cap_req_valid,
    output wire                           s_cap_req_ready,
    input  wire                           s_cap_req_write,
    input  wire [   `HDFE_TGT_ADDR_W-1:0] s_cap_req_addr,
    input  wire [   `HDFE_AXI_DATA_W-1:0] s_cap_req_wdata,
    input  wire [                    3:0] s_cap_req_wen,
    output wire                           s_cap_rsp_valid,
    output wire [   `HDFE_AXI_DATA_W-1:0] s_cap_rsp_rdata,
    output wire                           s_cap_rsp_err
);

  localparam BEAT_W = `HDFE_DAC_W;
  localparam INDEX_W = 13;
  localparam integer LAST_INDEX = `HDFE_CAP_SAMPLES / 2 - 1;
  localparam [INDEX_W-1:0] BEAT_LAST = LAST_INDEX[INDEX_W-1:0];
  localparam DELAY_W = `HDFE_OBS_DELAY_W;

  // selected antenna
  reg     [ BEAT_W-1:0] sel_x;
  reg     [ BEAT_W-1:0] sel_u;
  reg                   sel_valid;
  reg                   sel_quiet;
  reg                   sel_lost;
  reg                   sel_path_rst_n;
  reg                   sel_tok_busy;
  reg     [EPOCH_W-1:0] sel_epoch;
  reg                   sel_bank;
  reg     [DELAY_W-1:0] sel_delay;
  integer               ant;

  always @(*) begin
    sel_x          = {BEAT_W{1'b0}};
    sel_u          = {BEAT_W{1'b0}};
    sel_valid      = 1'b0;
    sel_quiet      = 1'b0;
    sel_lost       = 1'b0;
    sel_path_rst_n = 1'b0;
    sel_tok_busy   = 1'b0;
    sel_epoch      = {EPOCH_W{1'b0}};
    sel_bank       = 1'b0;
    sel_delay      = {DELAY_W{1'b0}};
    for (ant = 0; ant < NUM_ANT; ant = ant + 1)
    if (ant_sel == ant[1:0]) begin
      sel_x          = cap_x[ant*BEAT_W+:BEAT_W];
      sel_u          = cap_u[ant*BEAT_W+:BEAT_W];
      sel_valid      = cap_valid[ant];
      sel_quiet      = out_quiet[ant];
      sel_lost       = label_lost[ant];
      sel_path_rst_n = path_rst_n[ant];
      sel_tok_busy   = tok_busy[ant];
      sel_epoch      = epoch[ant*EPOCH_W+:EPOCH_W];
      sel_bank       = act_bank[ant];
      sel_delay      = obs_ant_ctrl[ant*32+`HDFE_OBS_DELAY_LSB+:DELAY_W];
    end
  end

  // start
  wire write_pending;
  wire start_now;

  assign start_now = rst_n & armed & sym_dl & ~sel_tok_busy & ~write_pending & ~processing &
      ~sel_lost;

  // tap and stream, one stage
  reg [ BEAT_W-1:0] x_reg;
  reg [ BEAT_W-1:0] u_reg;
  reg [ BEAT_W-1:0] y_reg;
  reg               valid_reg;
  reg               other_reg;
  reg               quiet_reg;
  reg               lost_reg;
  reg               path_rst_n_reg;
  reg               obs_valid_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg               tready_reg;

  always @(posedge clk) begin
    x_reg     <= sel_x;
    u_reg     <= sel_u;
    y_reg     <= s_axis_obs_tdata;
    epoch_reg <= sel_epoch;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg      <= 1'b0;
      other_reg      <= 1'b0;
      quiet_reg      <= 1'b0;
      lost_reg       <= 1'b0;
      path_rst_n_reg <= 1'b0;
      obs_valid_reg  <= 1'b0;
      tready_reg     <= 1'b0;
    end else begin
      valid_reg      <= sel_valid;
      other_reg      <= sym_other;
      quiet_reg      <= sel_quiet;
      lost_reg       <= sel_lost;
      path_rst_n_reg <= sel_path_rst_n;
      obs_valid_reg  <= s_axis_obs_tvalid & tready_reg;
      tready_reg     <= 1'b1;
    end
  end

  assign s_axis_obs_tready = tready_reg;

  // capture state
  reg                       running_reg;
  reg                       xu_run_reg;
  reg  [       INDEX_W-1:0] xu_index_reg;
  reg                       y_run_reg;
  reg  [       DELAY_W-1:0] y_wait_reg;
  reg  [       INDEX_W-1:0] y_index_reg;
  reg  [               1:0] tag_ant_reg;
  reg                       tag_bank_reg;
  reg  [       EPOCH_W-1:0] tag_epoch_reg;
  reg  [  `HDFE_TIME_W-1:0] tag_time_reg;

  // discard checks
  wire                      reset_hit;
  wire                      epoch_hit;
  wire                      stall_hit;
  wire                      gap_hit;
  wire                      other_hit;
  wire                      lost_hit;
  wire                      discard;
  wire                      finish;
  reg  [`HDFE_REASON_W-1:0] reason;

  assign reset_hit = ~rst_n | ~path_rst_n_reg;
  assign epoch_hit = epoch_reg != tag_epoch_reg;
  assign stall_hit = xu_run_reg & ~valid_reg;
  assign gap_hit = y_run_reg & ~obs_valid_reg;
  assign other_hit = xu_run_reg & other_reg;
  assign lost_hit = xu_run_reg & lost_reg;
  assign discard   = running_reg &
      (reset_hit | epoch_hit | quiet_reg | stall_hit | gap_hit | other_hit | lost_hit);
  assign finish = running_reg & ~discard & y_run_reg & (y_index_reg == BEAT_LAST);

  always @(*) begin
    if (reset_hit) reason = `HDFE_REASON_RESET;
    else if (epoch_hit) reason = `HDFE_REASON_EPOCH;
    else if (quiet_reg) reason = `HDFE_REASON_MUTE;
    else if (stall_hit) reason = `HDFE_REASON_STALL;
    else if (gap_hit) reason = `HDFE_REASON_OBS_GAP;
    else if (other_hit) reason = `HDFE_REASON_UPLINK;
    else reason = `HDFE_REASON_LABEL;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg  <= 1'b0;
      xu_run_reg   <= 1'b0;
      xu_index_reg <= {INDEX_W{1'b0}};
      y_run_reg    <= 1'b0;
      y_wait_reg   <= {DELAY_W{1'b0}};
      y_index_reg  <= {INDEX_W{1'b0}};
    end else if (start_now) begin
      running_reg  <= 1'b1;
      xu_run_reg   <= 1'b1;
      xu_index_reg <= {INDEX_W{1'b0}};
      y_run_reg    <= (sel_delay == {DELAY_W{1'b0}});
      y_wait_reg   <= sel_delay;
      y_index_reg  <= {INDEX_W{1'b0}};
    end else if (discard || finish) begin
      running_reg <= 1'b0;
      xu_run_reg  <= 1'b0;
      y_run_reg   <= 1'b0;
    end else if (running_reg) begin
      if (xu_run_reg) begin
        xu_index_reg <= xu_index_reg + 1'b1;
        if (xu_index_reg == BEAT_LAST) xu_run_reg <= 1'b0;
      end
      if (y_run_reg) begin
        y_index_reg <= y_index_reg + 1'b1;
      end else begin
        y_wait_reg <= y_wait_reg - 1'b1;
        if (y_wait_reg == {{(DELAY_W - 1) {1'b0}}, 1'b1}) y_run_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start_now) begin
      tag_ant_reg   <= ant_sel;
      tag_bank_reg  <= sel_bank;
      tag_epoch_reg <= sel_epoch;
      tag_time_reg  <= time_count;
    end
  end

  // word assembly, four beats a word
  reg  [3*BEAT_W-1:0] x_pack_reg;
  reg  [3*BEAT_W-1:0] u_pack_reg;
  reg  [3*BEAT_W-1:0] y_pack_reg;
  wire                xu_we;
  wire                y_we;

  always @(posedge clk) begin
    if (xu_run_reg) begin
      case (xu_index_reg[1:0])
        2'd0: begin
          x_pack_reg[0+:BEAT_W] <= x_reg;
          u_pack_reg[0+:BEAT_W] <= u_reg;
        end
        2'd1: begin
          x_pack_reg[BEAT_W+:BEAT_W] <= x_reg;
          u_pack_reg[BEAT_W+:BEAT_W] <= u_reg;
        end
        2'd2: begin
          x_pack_reg[2*BEAT_W+:BEAT_W] <= x_reg;
          u_pack_reg[2*BEAT_W+:BEAT_W] <= u_reg;
        end
        default: ;
      endcase
    end
    if (y_run_reg) begin
      case (y_index_reg[1:0])
        2'd0: y_pack_reg[0+:BEAT_W] <= y_reg;
        2'd1: y_pack_reg[BEAT_W+:BEAT_W] <= y_reg;
        2'd2: y_pack_reg[2*BEAT_W+:BEAT_W] <= y_reg;
        default: ;
      endcase
    end
  end

  assign xu_we = xu_run_reg & (xu_index_reg[1:0] == 2'd3);
  assign y_we  = y_run_reg & (y_index_reg[1:0] == 2'd3);

  // buffer and bus port
  wire bus_write;

  hdfe_obs_capbuf u_buf (
      .clk            (clk),
      .hw_rst_n       (hw_rst_n),
      .bus_block      (~rst_n | running_reg | start_now | processing),
      .xu_we          (xu_we),
      .xu_addr        (xu_index_reg[INDEX_W-1:2]),
      .x_wdata        ({x_reg, x_pack_reg}),
      .u_wdata        ({u_reg, u_pack_reg}),
      .y_we           (y_we),
      .y_addr         (y_index_reg[INDEX_W-1:2]),
      .y_wdata        ({y_reg, y_pack_reg}),
      .write_pending  (write_pending),
      .bus_write      (bus_write),
      .eng_rd_en      (cap_rd_en & processing),
      .eng_rd_addr    (cap_rd_addr),
      .eng_rd_data    (cap_rd_data),
      .s_cap_req_valid(s_cap_req_valid),
      .s_cap_req_ready(s_cap_req_ready),
      .s_cap_req_write(s_cap_req_write),
      .s_cap_req_addr (s_cap_req_addr),
      .s_cap_req_wdata(s_cap_req_wdata),
      .s_cap_req_wen  (s_cap_req_wen),
      .s_cap_rsp_valid(s_cap_rsp_valid),
      .s_cap_rsp_rdata(s_cap_rsp_rdata),
      .s_cap_rsp_err  (s_cap_rsp_err)
  );

  // results, kept through the engine reset
  reg                      full_reg;
  reg                      ev_done_reg;
  reg                      ev_discard_reg;
  reg [              31:0] done_count_reg;
  reg [              31:0] discard_count_reg;
  reg [`HDFE_REASON_W-1:0] reason_reg;
  reg [              31:0] tag_reg;
  reg [  `HDFE_TIME_W-1:0] time_reg;

  always @(posedge clk) begin
    if (!hw_rst_n) begin
      full_reg          <= 1'b0;
      ev_done_reg       <= 1'b0;
      ev_discard_reg    <= 1'b0;
      done_count_reg    <= 32'd0;
      discard_count_reg <= 32'd0;
      reason_reg        <= `HDFE_REASON_NONE;
      tag_reg           <= 32'd0;
      time_reg          <= {`HDFE_TIME_W{1'b0}};
    end else begin
      ev_done_reg    <= finish;
      ev_discard_reg <= discard;
      if (finish) begin
        full_reg <= 1'b1;
        tag_reg  <= {tag_epoch_reg[15:0], 11'd0, tag_bank_reg, 2'd0, tag_ant_reg};
        time_reg <= tag_time_reg;
        if (done_count_reg != 32'hffff_ffff) done_count_reg <= done_count_reg + 1'b1;
      end else if (start_now || bus_write) begin
        full_reg <= 1'b0;
      end
      if (discard) begin
        reason_reg <= reason;
        if (discard_count_reg != 32'hffff_ffff) discard_count_reg <= discard_count_reg + 1'b1;
      end
    end
  end

  assign capture_start = start_now;
  assign capture_end = discard | finish;
  assign capture_done = finish;
  assign buffer_full = full_reg;
  assign capture_ant = tag_ant_reg;
  assign capture_epoch = tag_epoch_reg;
  assign capture_bank = tag_bank_reg;
  assign obs_ant_sel = ant_sel;
  assign obs_settle = settling;
  assign obs_status = {
    26'd0, ant_sel, aligned, obs_ctrl[`HDFE_OBS_HOLD_BIT] & full_reg, full_reg, running_reg
  };
  assign cap_tag = tag_reg;
  assign cap_time = time_reg;
  assign cap_reason = reason_reg;
  assign cap_done_count = done_count_reg;
  assign cap_discard_count = discard_count_reg;
  assign ev_cap_done = ev_done_reg;
  assign ev_cap_discard = ev_discard_reg;

endmodule
