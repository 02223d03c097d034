`include "hdfe_defs.vh"

module hdfe_cfr_check (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        hw_rst_n,
    input logic                        adv,
    input logic [    `HDFE_CPLX_W-1:0] m_data,
    input logic [      `HDFE_SB_W-1:0] m_sb,
    input logic                        miss,
    input logic [`HDFE_APB_DATA_W-1:0] miss_count,
    input logic                        work_bank,
    input logic                        s_pulse_req_valid,
    input logic                        s_pulse_req_ready,
    input logic                        s_pulse_rsp_valid
);

  logic taken;

  assign taken = s_pulse_req_valid && s_pulse_req_ready;

  // output holds through a stall
  output_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !adv |=> $stable(m_data) && $stable(m_sb))
  else $error("cfr output changed without an advance");

  // miss counter
  miss_count_steps :
  assert property (@(posedge clk) disable iff (!hw_rst_n) 1 |=> (miss_count == $past(
      miss_count
  )) || ($past(
      miss
  ) && miss_count == $past(
      miss_count
  ) + 1))
  else $error("miss count changed without a miss");

  miss_count_saturates :
  assert property (@(posedge clk) disable iff (!hw_rst_n) miss && (&miss_count) |=> &miss_count)
  else $error("miss count wrapped");

  // kept state through a path reset
  miss_count_held_in_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> $stable(miss_count))
  else $error("miss count changed in a path reset");

  work_bank_held_in_reset :
  assert property (@(posedge clk) disable iff (!hw_rst_n) !rst_n |=> $stable(work_bank))
  else $error("working pulse bank loaded in a path reset");

  // one response per request, two cycles later
  response_follows :
  assert property (@(posedge clk) disable iff (!hw_rst_n) taken |-> ##2 s_pulse_rsp_valid)
  else $error("pulse bank request without its response");

  response_has_request :
  assert property (@(posedge clk) disable iff (!hw_rst_n) s_pulse_rsp_valid |-> $past(taken, 2))
  else $error("pulse bank response without a request");

endmodule

// the generator and pulse memory checkers bind below their own modules, so
// they live here beside the stage checker
/* verilator lint_off DECLFILENAME */
module hdfe_cfr_gen_check (
    input logic       clk,
    input logic       rst_n,
    input logic       load,
    input logic       entry,
    input logic [1:0] valid_reg,
    input logic       busy_reg,
    input logic       bank_reg,
    input logic       s_alloc,
    input logic       fill_valid,
    input logic       fill_entry_reg,
    input logic       fetch_grant,
    input logic       fetch_req
);

  // prefetch keeps ahead of the taps
  tap_word_present :
  assert property (@(posedge clk) disable iff (!rst_n) load |-> valid_reg[entry])
  else $error("generator played a tap before its word arrived");

  fill_into_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> !valid_reg[fill_entry_reg])
  else $error("generator word overwritten before it was played");

  grant_on_request :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_grant |-> fetch_req)
  else $error("pulse bank read granted without a request");

  // a pulse stays on its bank
  alloc_when_free :
  assert property (@(posedge clk) disable iff (!rst_n) s_alloc |-> !busy_reg)
  else $error("busy generator allocated");

  bank_held :
  assert property (@(posedge clk) disable iff (!rst_n) busy_reg |=> $stable(bank_reg))
  else $error("generator changed bank during its pulse");

endmodule

module hdfe_cfr_mem_check #(
    parameter int GENS = `HDFE_CFR_GENS
) (
    input logic            clk,
    input logic            rst_n,
    input logic            tok_busy,
    input logic            act_bank,
    input logic            work_bank,
    input logic [GENS-1:0] gen_busy,
    input logic [GENS-1:0] gen_bank,
    input logic [     1:0] ram_we,
    input logic            op_commit,
    input logic            op_bank_reg,
    input logic            take,
    input logic            allowed,
    input logic            req_bank,
    input logic            slot_read,
    input logic            slot_bank
);

  logic [1:0] reading;

  always_comb begin
    reading = 2'b00;
    for (int g = 0; g < GENS; g++) begin
      if (gen_busy[g]) reading[gen_bank[g]] = 1'b1;
    end
  end

  // a bank in use is never written
  for (genvar b = 0; b < 2; b++) begin : g_bank
    bank_write_idle :
    assert property (@(posedge clk) ram_we[b] |->
        rst_n && !tok_busy && act_bank != b && work_bank != b && !reading[b])
    else $error("pulse bank %0d written while selected or read", b);
  end

  // the bus and a generator never share a port
  bus_read_alone :
  assert property (@(posedge clk) !(take && allowed && slot_read && slot_bank == req_bank))
  else $error("bus read and generator read on one bank");

  bus_write_alone :
  assert property (@(posedge clk) !(op_commit && slot_read && slot_bank == op_bank_reg))
  else $error("bus write and generator read on one bank");

endmodule

/* verilator lint_on DECLFILENAME */

bind hdfe_cfr_stage hdfe_cfr_check u_cfr_check (
    .clk              (clk),
    .rst_n            (rst_n),
    .hw_rst_n         (hw_rst_n),
    .adv              (adv),
    .m_data           (m_data),
    .m_sb             (m_sb),
    .miss             (miss),
    .miss_count       (miss_count),
    .work_bank        (work_bank),
    .s_pulse_req_valid(s_pulse_req_valid),
    .s_pulse_req_ready(s_pulse_req_ready),
    .s_pulse_rsp_valid(s_pulse_rsp_valid)
);

bind hdfe_cfr_gen hdfe_cfr_gen_check u_gen_check (
    .clk           (clk),
    .rst_n         (rst_n),
    .load          (load),
    .entry         (entry),
    .valid_reg     (valid_reg),
    .busy_reg      (busy_reg),
    .bank_reg      (bank_reg),
    .s_alloc       (s_alloc),
    .fill_valid    (fill_valid),
    .fill_entry_reg(fill_entry_reg),
    .fetch_grant   (fetch_grant),
    .fetch_req     (fetch_req)
);

bind hdfe_cfr_pulse_mem hdfe_cfr_mem_check u_mem_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .tok_busy   (tok_busy),
    .act_bank   (act_bank),
    .work_bank  (work_bank),
    .gen_busy   (gen_busy),
    .gen_bank   (gen_bank),
    .ram_we     (ram_we),
    .op_commit  (op_commit),
    .op_bank_reg(op_bank_reg),
    .take       (take),
    .allowed    (allowed),
    .req_bank   (req_bank),
    .slot_read  (slot_read),
    .slot_bank  (slot_bank)
);
