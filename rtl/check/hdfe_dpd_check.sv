`include "hdfe_defs.vh"

module hdfe_dpd_check #(
    parameter int NUM_LUT = 12
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   hw_rst_n,
    input logic                   adv,
    input logic                   act_bank,
    input logic                   eng_owner,
    input logic                   tok_busy,
    input logic                   sw_flip_busy,
    input logic                   lut_busy,
    input logic                   s_flip,
    input logic                   bank_reg,
    input logic [2*NUM_LUT*7-1:0] lane_rd_addr,
    input logic [    NUM_LUT-1:0] dp_wr_en,
    input logic [            6:0] dp_wr_addr,
    input logic                   mirror_we,
    input logic                   s_lut_req_valid,
    input logic                   s_lut_req_ready,
    input logic                   s_lut_req_write,
    input logic                   req_bank,
    input logic [            3:0] req_lut,
    input logic                   s_lut_rsp_valid,
    input logic                   s_lut_rsp_err,
    input logic [            1:0] sat_events_reg
);

  localparam int ADDR_W = 7;

  logic flip_pair;
  logic [2*NUM_LUT-1:0] lane_bank;
  logic write_accept;
  logic write_busy;
  logic refuse_pending;
  logic write_taken;
  logic taken_reg;
  logic held_bank;
  logic held_busy;

  assign flip_pair = adv && s_flip;
  assign write_accept = s_lut_req_valid && s_lut_req_ready && s_lut_req_write;
  assign write_busy = eng_owner || tok_busy || sw_flip_busy || !rst_n || (req_bank == act_bank) ||
      (req_bank == bank_reg);
  assign write_taken = write_accept && !write_busy && (int'(req_lut) < NUM_LUT);
  assign held_busy = eng_owner || tok_busy || sw_flip_busy || !rst_n || (held_bank == act_bank) ||
      (held_bank == bank_reg);

  always_comb begin
    for (int slot = 0; slot < 2 * NUM_LUT; slot++) begin
      lane_bank[slot] = lane_rd_addr[slot*ADDR_W+ADDR_W-1];
    end
  end

  // bank select
  logic bank_prev;
  logic rst_prev;
  logic flip_prev;

  always_ff @(posedge clk) begin
    if (write_accept) held_bank <= req_bank;
    bank_prev <= bank_reg;
    rst_prev  <= rst_n;
    flip_prev <= flip_pair;
  end

  bank_on_flip_only :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (rst_n && rst_prev && (bank_reg != bank_prev)) |-> flip_prev)
  else $error("lut bank select changed without a flip pair");

  bank_loads_on_flip :
  assert property (@(posedge clk) disable iff (!rst_n) flip_pair |=> (bank_reg == $past(act_bank)))
  else $error("flip pair did not load act_bank");

  // both samples of a pair read one bank, so a flip lands on the earlier one
  pair_reads_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) adv |-> ((&lane_bank) || !(|lane_bank)))
  else $error("lanes of one pair read different banks");

  flip_pair_reads_new_bank :
  assert property (@(posedge clk) disable iff (!rst_n) flip_pair |-> (lane_bank[0] == act_bank))
  else $error("flip pair read the old bank");

  // writes
  no_write_to_active_bank :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (|dp_wr_en) |-> (dp_wr_addr[ADDR_W-1] != bank_reg))
  else $error("datapath write to the bank being read");

  no_write_to_live_bank :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (|dp_wr_en) |-> (dp_wr_addr[ADDR_W-1] != act_bank))
  else $error("datapath write to the active bank");

  no_flip_while_writing :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (lut_busy && $past(lut_busy)) |-> (act_bank == $past(act_bank)))
  else $error("flip landed while the port wrote");

  one_lut_per_write :
  assert property (@(posedge clk) disable iff (!hw_rst_n) $onehot0(dp_wr_en))
  else $error("datapath write to more than one lut");

  // refused writes
  always_ff @(posedge clk) begin
    if (!hw_rst_n) begin
      taken_reg <= 1'b0;
    end else begin
      taken_reg <= write_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (!hw_rst_n) begin
      refuse_pending <= 1'b0;
    end else if ((write_accept && write_busy) || (taken_reg && held_busy)) begin
      refuse_pending <= 1'b1;
    end else if (s_lut_rsp_valid) begin
      refuse_pending <= 1'b0;
    end
  end

  busy_write_refused :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (write_accept && write_busy) |-> ##2 (s_lut_rsp_valid && s_lut_rsp_err))
  else $error("bus write while busy was not refused");

  refused_write_changes_nothing :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      refuse_pending |-> (!(|dp_wr_en) && !mirror_we))
  else $error("refused bus write reached a ram");

  // the port checks a write again in the cycle after it takes it
  late_busy_write_refused :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (taken_reg && held_busy) |-> ##2 (s_lut_rsp_valid && s_lut_rsp_err))
  else $error("bus write that became busy was not refused");

  accepted_write_answered :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (taken_reg && !held_busy) |-> ##7 (s_lut_rsp_valid && !s_lut_rsp_err))
  else $error("bus write was not answered in time");

  // saturation count kept through a path reset
  no_saturation_from_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> sat_events_reg == 2'd0)
  else $error("saturation counted from a path reset cycle");

endmodule

bind hdfe_dpd_actuator hdfe_dpd_check #(
    .NUM_LUT(NUM_LUT)
) u_dpd_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .hw_rst_n       (hw_rst_n),
    .adv            (adv),
    .act_bank       (act_bank),
    .eng_owner      (eng_owner),
    .tok_busy       (tok_busy),
    .sw_flip_busy   (sw_flip_busy),
    .lut_busy       (lut_busy),
    .s_flip         (s_sb[`HDFE_SB_FLIP]),
    .bank_reg       (bank_reg),
    .lane_rd_addr   (lane_rd_addr),
    .dp_wr_en       (dp_wr_en),
    .dp_wr_addr     (dp_wr_addr),
    .mirror_we      (u_port.mirror_we),
    .s_lut_req_valid(s_lut_req_valid),
    .s_lut_req_ready(s_lut_req_ready),
    .s_lut_req_write(s_lut_req_write),
    .req_bank       (s_lut_req_addr[8]),
    .req_lut        (s_lut_req_addr[7:4]),
    .s_lut_rsp_valid(s_lut_rsp_valid),
    .s_lut_rsp_err  (s_lut_rsp_err),
    .sat_events_reg (sat_events_reg)
);

// the basis checker binds below its own module and lives here beside the
// actuator checker
/* verilator lint_off DECLFILENAME */
module hdfe_dpd_basis_check (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         adv,
    input logic [`HDFE_DPD_SCALE_W-1:0] act_scale,
    input logic                         scale_load,
    input logic                         scale_force,
    input logic                         scale_change
);

  localparam int LEAD = 3;
  localparam int GAP = 4;

  // active scale at the last few advancing edges
  logic [`HDFE_DPD_SCALE_W-1:0] act_history[LEAD];
  int unsigned since_change;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int edge_count = 0; edge_count < LEAD; edge_count++) begin
        act_history[edge_count] <= act_scale;
      end
      since_change <= GAP;
    end else if (adv) begin
      act_history[0] <= act_scale;
      for (int edge_count = 1; edge_count < LEAD; edge_count++) begin
        act_history[edge_count] <= act_history[edge_count-1];
      end
      if (scale_change) since_change <= 1;
      else if (since_change < GAP) since_change <= since_change + 1;
    end
  end

  // The alternate index of the two pairs ahead of a token is made with the
  // incoming scale, so the active group must hold it three pairs early. A
  // forced token is exempt because only cleared pairs lie ahead of it.
  scale_ready_before_token :
  assert property (@(posedge clk) disable iff (!rst_n)
      (adv && scale_load && !scale_force) |->
      ((act_history[0] == act_scale) && (act_history[1] == act_scale) &&
       (act_history[2] == act_scale)))
  else $error("index scale changed less than three pairs before its token");

  scale_changes_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (adv && scale_change) |-> (since_change >= GAP))
  else $error("two index scale changes within four pairs");

endmodule

bind hdfe_dpd_basis hdfe_dpd_basis_check u_dpd_basis_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .adv         (adv),
    .act_scale   (act_scale),
    .scale_load  (scale_load),
    .scale_force (sb_delay_reg[MAG_DELAY][`HDFE_SB_FORCE]),
    .scale_change(scale_change)
);
