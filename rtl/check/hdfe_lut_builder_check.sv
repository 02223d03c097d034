`include "hdfe_defs.vh"

module hdfe_lut_builder_check #(
    parameter int NUM_ANT = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  halt,
    input logic                  run,
    input logic                  claim,
    input logic                  outstanding,
    input logic                  done,
    input logic                  done_out,
    input logic                  built,
    input logic [   NUM_ANT-1:0] flip_req,
    input logic [          31:0] flip_epoch,
    input logic                  flip_bank,
    input logic [NUM_ANT*32-1:0] epoch,
    input logic [   NUM_ANT-1:0] act_bank,
    input logic [   NUM_ANT-1:0] req_valid,
    input logic                  request,
    input logic                  req_accept,
    input logic                  req_write,
    input logic                  req_bank,
    input logic                  tag_bank,
    input logic [           1:0] ant,
    input logic                  acc_blend_read,
    input logic                  acc_addend_read,
    input logic                  buf_diff_read,
    input logic                  buf_addend_read,
    input logic                  buf_ext_read,
    input logic                  buf_pack_write,
    input logic                  buf_ext_write,
    input logic                  add_in,
    input logic                  product_valid,
    input logic                  pow_issue,
    input logic                  pow_first_round,
    input logic                  pow_out_valid,
    input logic [           2:0] pow_round,
    input logic [           2:0] pow_out_power,
    input logic [           5:0] pow_issue_entry,
    input logic [           5:0] pow_out_entry
);

  // requests
  one_port_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      req_valid
  ) && ((req_valid == '0) || req_valid[ant]))
  else $error("builder request to a port other than its antenna's");

  port_valid_agrees :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid != '0) == request)
  else $error("port request differs from the builder's own");

  one_request_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) (req_valid != '0) |-> !outstanding)
  else $error("builder request while one is outstanding");

  request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((req_valid != '0) && !req_accept) |=> ((req_valid != '0) || halt))
  else $error("builder request withdrawn without a halt");

  write_under_claim :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((req_valid != '0) && req_write) |-> (claim && (req_bank != tag_bank)))
  else $error("builder write outside the claim or to the live bank");

  read_live_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((req_valid != '0) && !req_write) |-> (req_bank == tag_bank))
  else $error("builder read of a bank other than the live one");

  nothing_after_halt :
  assert property (@(posedge clk) disable iff (!rst_n) halt |-> (req_valid == '0) && (flip_req == '0))
  else $error("builder request in a halt cycle");

  // claim and flip
  claim_within_run :
  assert property (@(posedge clk) disable iff (!rst_n) claim |-> (run || done))
  else $error("claim held outside a build");

  claim_ends_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> !claim)
  else $error("claim held after the flip request or the end of the build");

  flip_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) (flip_req != '0) |-> (done && claim))
  else $error("flip request without done or without the claim");

  one_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (flip_req != '0) |=> (flip_req == '0))
  else $error("flip request longer than one cycle");

  // antennas whose epoch and live bank equal the flip tag
  logic [NUM_ANT-1:0] on_tag;

  always_comb begin
    for (int a = 0; a < NUM_ANT; a++) begin
      on_tag[a] = (epoch[a*32+:32] == flip_epoch) && (act_bank[a] == flip_bank);
    end
  end

  flip_at_tag :
  assert property (@(posedge clk) disable iff (!rst_n) (flip_req & ~on_tag) == '0)
  else $error("flip request while the antenna's epoch or live bank differs from the flip tag");

  built_needs_flip :
  assert property (@(posedge clk) disable iff (!rst_n) (done_out && built) |-> (flip_req != '0))
  else $error("done with built high and no flip request");

  // datapath memory ports
  acc_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_blend_read && acc_addend_read))
  else $error("two accumulator reads in one cycle");

  buffer_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {buf_diff_read, buf_addend_read, buf_ext_read}
  ))
  else $error("two buffer reads in one cycle");

  buffer_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(buf_pack_write && buf_ext_write))
  else $error("two buffer writes in one cycle");

  product_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) add_in |-> product_valid)
  else $error("product missing at the adder");

  // the power fill feeds each product straight back, so it must belong to the issued entry
  power_recirculation :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pow_issue && !pow_first_round) |->
      (pow_out_valid && (pow_out_power == pow_round) && (pow_out_entry == pow_issue_entry)))
  else $error("power fill product out of step");

endmodule

bind hdfe_lut_builder hdfe_lut_builder_check #(
    .NUM_ANT(NUM_ANT)
) u_lut_builder_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .halt           (halt),
    .run            (run_reg),
    .claim          (claim_reg),
    .outstanding    (outstanding_reg),
    .done           (done_reg),
    .done_out       (done),
    .built          (built),
    .flip_req       (flip_req),
    .flip_epoch     (flip_epoch),
    .flip_bank      (flip_bank),
    .epoch          (epoch),
    .act_bank       (act_bank),
    .req_valid      (m_lut_req_valid),
    .request        (req_valid),
    .req_accept     (req_accept),
    .req_write      (m_lut_req_write),
    .req_bank       (m_lut_req_addr[8]),
    .tag_bank       (tag_bank_reg),
    .ant            (ant_reg),
    .acc_blend_read (u_dp.iss_blend),
    .acc_addend_read(u_dp.addend_acc),
    .buf_diff_read  (u_dp.iss_diff),
    .buf_addend_read(u_dp.addend_live),
    .buf_ext_read   (u_dp.ext_rd_en),
    .buf_pack_write (u_dp.pack_write),
    .buf_ext_write  (u_dp.ext_wr_en),
    .add_in         (u_dp.meta_valid[u_dp.ADD_IN]),
    .product_valid  (u_dp.product_re_valid && u_dp.product_im_valid),
    .pow_issue      (u_pow.issue),
    .pow_first_round(u_pow.first_round),
    .pow_out_valid  (u_pow.out_valid),
    .pow_round      (u_pow.round_reg),
    .pow_out_power  (u_pow.out_power),
    .pow_issue_entry(u_pow.issue_entry),
    .pow_out_entry  (u_pow.out_entry)
);

// the LUT port's builder requester is checked here beside the builder
/* verilator lint_off DECLFILENAME */
module hdfe_lut_port_bld_check (
    input logic clk,
    input logic hw_rst_n,
    input logic path_rst_n,
    input logic eng_owner,
    input logic tok_busy,
    input logic act_bank,
    input logic work_bank,
    input logic bld_accept,
    input logic bld_write,
    input logic bld_bank,
    input logic bld_rsp_valid,
    input logic bld_rsp_err,
    input logic bus_rsp_valid
);

  logic bank_busy;

  assign bank_busy = !path_rst_n || !eng_owner || tok_busy || (bld_bank == act_bank) ||
      (bld_bank == work_bank);

  builder_write_refused :
  assert property (@(posedge clk) disable iff (!hw_rst_n)
      (bld_accept && bld_write && bank_busy) |-> ##2 (bld_rsp_valid && bld_rsp_err))
  else $error("builder write to a busy bank was not refused");

  one_answer :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !(bld_rsp_valid && bus_rsp_valid))
  else $error("bus and builder answered in one cycle");

endmodule

bind hdfe_dpd_lut_port hdfe_lut_port_bld_check u_lut_port_bld_check (
    .clk          (clk),
    .hw_rst_n     (hw_rst_n),
    .path_rst_n   (path_rst_n),
    .eng_owner    (eng_owner),
    .tok_busy     (tok_busy),
    .act_bank     (act_bank),
    .work_bank    (work_bank),
    .bld_accept   (s_bld_req_valid && s_bld_req_ready),
    .bld_write    (s_bld_req_write),
    .bld_bank     (s_bld_req_addr[8]),
    .bld_rsp_valid(s_bld_rsp_valid),
    .bld_rsp_err  (s_bld_rsp_err),
    .bus_rsp_valid(s_lut_rsp_valid)
);
