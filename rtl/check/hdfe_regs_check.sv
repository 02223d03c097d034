`include "hdfe_defs.vh"

module hdfe_regs_check #(
    parameter NUM_ANT = 4
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_apb_psel,
    input logic                           s_apb_penable,
    input logic                           s_apb_pwrite,
    input logic                           s_apb_pready,
    input logic                           s_apb_pslverr,
    input logic [            NUM_ANT-1:0] req_valid,
    input logic [          2*NUM_ANT-1:0] req_mode,
    input logic [            NUM_ANT-1:0] req_flip,
    input logic [         64*NUM_ANT-1:0] req_tag,
    input logic [            NUM_ANT-1:0] req_cancel,
    input logic [            NUM_ANT-1:0] sw_busy,
    input logic [            NUM_ANT-1:0] eng_owner,
    input logic [            NUM_ANT-1:0] lut_busy,
    input logic [            NUM_ANT-1:0] land_copy,
    input logic [NUM_ANT*`HDFE_GRP_W-1:0] act_grp,
    input logic [            NUM_ANT-1:0] ev_reject,
    input logic [            NUM_ANT-1:0] ev_landed,
    input logic [                   31:0] irq_status_reg,
    input logic [                   31:0] irq_enable_reg,
    input logic                           irq,
    input logic                           eng_reg_sel,
    input logic [            NUM_ANT-1:0] ovp_clear,
    input logic [            NUM_ANT-1:0] meter_ready_clear,
    input logic [            NUM_ANT-1:0] meter_overrun_clear
);

  logic apb_access;
  logic apb_write;

  assign apb_access = s_apb_psel & s_apb_penable;
  assign apb_write  = apb_access & s_apb_pwrite;

  // bus, a write acts in the first access cycle and answers in the second
  ready_after_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      apb_access && !s_apb_pready |=> s_apb_pready);

  ready_for_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |=> !s_apb_pready);

  error_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_apb_pslverr |-> apb_access && s_apb_pready);

  // the engine select and the clear strobes, loaded in the setup phase,
  // act in the first access cycle only
  strobes_in_first_access_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_reg_sel || (|ovp_clear) || (|meter_ready_clear) || (|meter_overrun_clear) |->
      apb_access && !s_apb_pready);

  clears_from_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|ovp_clear) || (|meter_ready_clear) || (|meter_overrun_clear) |-> s_apb_pwrite);

  requests_from_good_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|req_valid) || (|req_cancel) |-> apb_write && !s_apb_pready ##1 !s_apb_pslverr);

  one_request_per_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({req_valid, req_cancel}));

  // interrupt
  irq_follows_pending :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(irq_status_reg & irq_enable_reg));

  genvar a;
  generate
    for (a = 0; a < NUM_ANT; a = a + 1) begin : g_ant
      request_accepted_only_when_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
          req_valid[a] |-> !sw_busy[a] && req_mode[2*a+:2] != 2'd3 &&
                           !(req_flip[a] && (eng_owner[a] || lut_busy[a])));

      active_changes_on_landing_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          !land_copy[a] |=> act_grp[a*`HDFE_GRP_W+:`HDFE_GRP_W] ==
                            $past(
          act_grp[a*`HDFE_GRP_W+:`HDFE_GRP_W]
      ));

      tag_holds_while_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          sw_busy[a] |=> req_tag[64*a+:64] == $past(
          req_tag[64*a+:64]
      ));

      landed_is_recorded :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_landed[a] |=> irq_status_reg[`HDFE_IRQ_LANDED_LSB+a]);

      reject_is_recorded :
      assert property (@(posedge clk) disable iff (!rst_n)
          ev_reject[a] |=> irq_status_reg[`HDFE_IRQ_REJECT_LSB+a]);
    end
  endgenerate

endmodule

bind hdfe_apb_regs hdfe_regs_check #(
    .NUM_ANT(NUM_ANT)
) u_regs_check (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite(s_apb_pwrite),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .req_valid(req_valid),
    .req_mode(req_mode),
    .req_flip(req_flip),
    .req_tag(req_tag),
    .req_cancel(req_cancel),
    .sw_busy(sw_busy),
    .eng_owner(eng_owner),
    .lut_busy(lut_busy),
    .land_copy(land_copy),
    .act_grp(act_grp),
    .ev_reject(ev_reject),
    .ev_landed(ev_landed),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .irq(irq),
    .eng_reg_sel(eng_reg_sel),
    .ovp_clear(ovp_clear),
    .meter_ready_clear(meter_ready_clear),
    .meter_overrun_clear(meter_overrun_clear)
);
