`include "hdfe_defs.vh"

module hdfe_own_formal #(
    parameter integer NUM_LUT = 2
) (
    input wire                        clk,
    input wire                        path_rst_n,
    input wire [    `HDFE_TIME_W-1:0] time_count,
    input wire                        req_valid,
    input wire [    `HDFE_MODE_W-1:0] req_mode,
    input wire                        req_flip,
    input wire [    `HDFE_TIME_W-1:0] req_tag,
    input wire                        req_cancel,
    input wire                        adapt_en_req,
    input wire                        eng_idle,
    input wire                        eng_flip_req,
    input wire [                31:0] eng_flip_epoch,
    input wire                        eng_flip_bank,
    input wire                        accept,
    input wire                        sos,
    input wire                        exit_go,
    input wire                        act_go,
    input wire                        cfr_go,
    input wire                        shadow_pulse_bank,
    input wire                        s_lut_req_valid,
    input wire                        s_lut_req_write,
    input wire [                 8:0] s_lut_req_addr,
    input wire [`HDFE_AXI_DATA_W-1:0] s_lut_req_wdata,
    input wire [                 3:0] s_lut_req_wen,
    input wire                        s_bld_req_valid,
    input wire                        s_bld_req_write,
    input wire [                 8:0] s_bld_req_addr,
    input wire [`HDFE_AXI_DATA_W-1:0] s_bld_req_wdata,
    input wire                        s_pulse_req_valid,
    input wire                        s_pulse_req_write,
    input wire [                 6:0] s_pulse_req_addr,
    input wire [`HDFE_AXI_DATA_W-1:0] s_pulse_req_wdata,
    input wire [                 3:0] s_pulse_req_wen,
    input wire [  `HDFE_CFR_GENS-1:0] gen_busy,
    input wire [  `HDFE_CFR_GENS-1:0] gen_bank,
    input wire [  `HDFE_CFR_GENS-1:0] gen_fetch_req,
    input wire [5*`HDFE_CFR_GENS-1:0] gen_fetch_word
);

  localparam integer TIME_W = `HDFE_TIME_W;
  localparam integer QUEUE = 3;

  // commit engine and its surroundings
  wire lut_busy;

  // the LUT port drives its busy flag
  `define HDFE_FORMAL_PORT_BUSY
  `include "hdfe_formal_env.svh"

  reg  [      1:0] act_passed;
  reg  [      1:0] cfr_passed;

  wire             forced_now = accept & forced_wait;
  wire             mark_now = forced_now | land_tok | land_flip;
  wire             pop = exit_go & path_rst_n & (q_count != 2'd0) & (act_passed != 2'd0) &
                         (cfr_passed != 2'd0);

  always @* begin
    exit_tok  = pop & (q_tok[0] | q_forced[0]);
    exit_flip = pop & (q_flip[0] | q_forced[0]);
  end

  integer entry;
  reg [1:0] base;

  always @(posedge clk) begin
    if (!rst_n || !path_rst_n) begin
      q_count     <= 2'd0;
      q_tok       <= {QUEUE{1'b0}};
      q_flip      <= {QUEUE{1'b0}};
      q_forced    <= {QUEUE{1'b0}};
      q_sw        <= {QUEUE{1'b0}};
      q_eng       <= {QUEUE{1'b0}};
      forced_wait <= 1'b1;
    end else begin
      if (accept) forced_wait <= 1'b0;
      base = q_count - {1'b0, pop};
      if (pop) begin
        for (entry = 0; entry < QUEUE - 1; entry = entry + 1) begin
          q_tok[entry]    <= q_tok[entry+1];
          q_flip[entry]   <= q_flip[entry+1];
          q_forced[entry] <= q_forced[entry+1];
          q_sw[entry]     <= q_sw[entry+1];
          q_eng[entry]    <= q_eng[entry+1];
        end
        q_tok[QUEUE-1]    <= 1'b0;
        q_flip[QUEUE-1]   <= 1'b0;
        q_forced[QUEUE-1] <= 1'b0;
        q_sw[QUEUE-1]     <= 1'b0;
        q_eng[QUEUE-1]    <= 1'b0;
      end
      if (mark_now && base < QUEUE) begin
        q_tok[base]    <= land_tok;
        q_flip[base]   <= land_flip;
        q_forced[base] <= forced_now;
        q_sw[base]     <= land_tok;
        q_eng[base]    <= eng_flip_done;
      end
      if (mark_now && base < QUEUE) q_count <= base + 2'd1;
      else q_count <= base;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) overflow <= 1'b0;
    else if (mark_now && q_count == QUEUE && !pop) overflow <= 1'b1;
  end

  wire forced_flight = |(q_forced & ((1 << q_count) - 1));
  wire sw_in_path = |(q_sw & ((1 << q_count) - 1));
  wire eng_in_path = |(q_eng & ((1 << q_count) - 1));


  // entry ages, shifted with the queue
  // The CFR stages alone hold hundreds of samples, so 15 cycles from the
  // ingress to the actuator is well short of the real path.
  localparam [3:0] ACT_DELAY = 4'd15;
  reg [3:0] age[0:QUEUE-1];
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < QUEUE; slot = slot + 1) begin
      if (pop) age[slot] <= (slot < QUEUE - 1) ? age[slot+1] + {3'd0, age[slot+1] != 4'hf} : 4'd0;
      else age[slot] <= age[slot] + {3'd0, age[slot] != 4'hf};
    end
    if (mark_now) age[q_count-{1'b0, pop}] <= 4'd0;
  end

  // a marked sample reaches the CFR working copy and the actuator before it leaves
  wire act_pass = act_go & path_rst_n & (act_passed < q_count) & (age[act_passed] >= ACT_DELAY);
  wire cfr_pass = cfr_go & path_rst_n & (cfr_passed < q_count);
  wire act_flip = (q_flip[act_passed] | q_forced[act_passed]);
  wire cfr_tok = (q_tok[cfr_passed] | q_forced[cfr_passed]);

  reg work_bank;
  reg pulse_act;
  reg pulse_work;

  always @(posedge clk) begin
    if (!rst_n || !path_rst_n) begin
      act_passed <= 2'd0;
      cfr_passed <= 2'd0;
    end else begin
      act_passed <= act_passed + {1'b0, act_pass} - {1'b0, pop};
      cfr_passed <= cfr_passed + {1'b0, cfr_pass} - {1'b0, pop};
    end

    // actuator bank select, which follows act_bank through a path reset
    if (!rst_n) work_bank <= 1'b0;
    else if (!path_rst_n) work_bank <= act_bank;
    else if (act_pass && act_flip) work_bank <= act_bank;

    // pulse bank of the active group and of the stage's working copy
    if (!rst_n) pulse_act <= 1'b0;
    else if (land_copy) pulse_act <= shadow_pulse_bank;
    if (!rst_n) pulse_work <= 1'b0;
    else if (cfr_pass && cfr_tok) pulse_work <= pulse_act;
  end

  wire tok_busy = (q_count != 2'd0) | mark_now;

  // the input skid still takes a sample in the first cycle of a path reset
  reg path_live;

  always @(posedge clk) path_live <= rst_n & path_rst_n;
  always @* if (!path_rst_n && !path_live) assume (!accept);

  // LUT port with its mirror left out
  wire                        s_lut_req_ready;
  wire                        s_lut_rsp_valid;
  wire [`HDFE_AXI_DATA_W-1:0] s_lut_rsp_rdata;
  wire                        s_lut_rsp_err;
  wire                        s_bld_req_ready;
  wire                        s_bld_rsp_valid;
  wire [`HDFE_AXI_DATA_W-1:0] s_bld_rsp_rdata;
  wire                        s_bld_rsp_err;
  wire                        bld_work_bank;
  wire [         NUM_LUT-1:0] dp_wr_en;
  wire [                 6:0] dp_wr_addr;
  wire [                63:0] dp_wr_data;

  hdfe_dpd_lut_port #(
      .NUM_LUT(NUM_LUT)
  ) u_lut (
      .clk            (clk),
      .hw_rst_n       (rst_n),
      .path_rst_n     (path_rst_n),
      .eng_owner      (eng_owner),
      .tok_busy       (tok_busy),
      .sw_flip_busy   (sw_flip_busy),
      .act_bank       (act_bank),
      .work_bank      (work_bank),
      .s_lut_req_valid(s_lut_req_valid),
      .s_lut_req_ready(s_lut_req_ready),
      .s_lut_req_write(s_lut_req_write),
      .s_lut_req_addr (s_lut_req_addr),
      .s_lut_req_wdata(s_lut_req_wdata),
      .s_lut_req_wen  (s_lut_req_wen),
      .s_lut_rsp_valid(s_lut_rsp_valid),
      .s_lut_rsp_rdata(s_lut_rsp_rdata),
      .s_lut_rsp_err  (s_lut_rsp_err),
      .s_bld_req_valid(s_bld_req_valid),
      .s_bld_req_ready(s_bld_req_ready),
      .s_bld_req_write(s_bld_req_write),
      .s_bld_req_addr (s_bld_req_addr),
      .s_bld_req_wdata(s_bld_req_wdata),
      .s_bld_rsp_valid(s_bld_rsp_valid),
      .s_bld_rsp_rdata(s_bld_rsp_rdata),
      .s_bld_rsp_err  (s_bld_rsp_err),
      .bld_work_bank  (bld_work_bank),
      .write_busy     (lut_busy),
      .dp_wr_en       (dp_wr_en),
      .dp_wr_addr     (dp_wr_addr),
      .dp_wr_data     (dp_wr_data)
  );

  // pulse memory of one stage
  wire [  `HDFE_CFR_GENS-1:0] fetch_grant;
  wire [  `HDFE_CFR_GENS-1:0] fill_valid;
  wire [               255:0] fill_data;
  wire                        s_pulse_req_ready;
  wire                        s_pulse_rsp_valid;
  wire [`HDFE_AXI_DATA_W-1:0] s_pulse_rsp_rdata;
  wire                        s_pulse_rsp_err;

  hdfe_cfr_pulse_mem u_pulse (
      .clk              (clk),
      .rst_n            (path_rst_n),
      .hw_rst_n         (rst_n),
      .tok_busy         (tok_busy),
      .act_bank         (pulse_act),
      .work_bank        (pulse_work),
      .gen_busy         (gen_busy),
      .gen_bank         (gen_bank),
      .gen_fetch_req    (gen_fetch_req),
      .gen_fetch_word   (gen_fetch_word),
      .fetch_grant      (fetch_grant),
      .fill_valid       (fill_valid),
      .fill_data        (fill_data),
      .s_pulse_req_valid(s_pulse_req_valid),
      .s_pulse_req_ready(s_pulse_req_ready),
      .s_pulse_req_write(s_pulse_req_write),
      .s_pulse_req_addr (s_pulse_req_addr),
      .s_pulse_req_wdata(s_pulse_req_wdata),
      .s_pulse_req_wen  (s_pulse_req_wen),
      .s_pulse_rsp_valid(s_pulse_rsp_valid),
      .s_pulse_rsp_rdata(s_pulse_rsp_rdata),
      .s_pulse_rsp_err  (s_pulse_rsp_err)
  );

  reg [1:0] reading;
  integer gen;

  always @* begin
    reading = 2'b00;
    for (gen = 0; gen < `HDFE_CFR_GENS; gen = gen + 1) begin
      if (gen_busy[gen]) reading[gen_bank[gen]] = 1'b1;
    end
  end

  wire lut_write = |dp_wr_en;
  wire lut_bank = dp_wr_addr[6];
  wire lut_by_builder = u_lut.rsp_bld_reg;
  wire lut_take = u_lut.req_accept & u_lut.req_write & ~u_lut.refused;
  wire lut_take_bank = u_lut.req_bank;
  wire lut_take_builder = u_lut.take_bld;

  // second check and the writes after it
  wire lut_go = (u_lut.state_reg == 3'd3) && (u_lut.state_next == 3'd4);
  wire lut_held_bank = u_lut.addr_reg[8];
  wire lut_writing = (u_lut.state_reg == 3'd4) || (u_lut.state_reg == 3'd5);

  always @* begin
    if (rst_n) begin
`ifdef OWN_LUT_WRITE
      lut_write_not_read: assert (!lut_write || lut_bank != work_bank);
      lut_write_idle_bank: assert (!lut_write || (lut_bank != act_bank && lut_bank != work_bank));
      lut_write_no_flip: assert (!lut_writing || !land_flip);
`elsif OWN_LUT
      lut_take_idle_bank: assert (!lut_take || (lut_take_bank != act_bank && lut_take_bank != work_bank));
      lut_take_no_flight: assert (!lut_take || (!tok_busy && !sw_flip_busy));
      lut_take_owner: assert (!lut_take || (lut_take_builder == eng_owner));
      lut_take_live: assert (!lut_take || path_rst_n);
      lut_held_idle_bank: assert (!lut_go || (lut_held_bank != act_bank && lut_held_bank != work_bank));
      lut_held_no_flight: assert (!lut_go || (!tok_busy && !sw_flip_busy));
      lut_held_owner: assert (!lut_go || (lut_by_builder == eng_owner));
      lut_held_live: assert (!lut_go || path_rst_n);
      lut_write_not_read: assert (!lut_write || lut_bank != work_bank);
`else
      pulse_write_idle_bank0: assert (!u_pulse.ram_we[0] || (pulse_act != 1'b0 && pulse_work != 1'b0 && !reading[0]));
      pulse_write_idle_bank1: assert (!u_pulse.ram_we[1] || (pulse_act != 1'b1 && pulse_work != 1'b1 && !reading[1]));
      pulse_write_no_flight: assert (!(|u_pulse.ram_we) || (!tok_busy && path_rst_n));
`endif
    end
  end

  // reachability
  always @* begin
    if (rst_n) begin
      cover_bus_write: cover (lut_write && !lut_by_builder && u_lut.count_reg == 3'd4);
      cover_builder_write: cover (lut_write && lut_by_builder && u_lut.count_reg == 3'd4);
      cover_write_held_refused: cover (u_lut.state_reg == 3'd3 && u_lut.state_next == 3'd1 && !lut_by_builder && sw_flip_busy);
      cover_flip_request_refused: cover (req_valid && req_flip && !eng_owner && !sw_busy && lut_busy);
      cover_write_through_reset: cover (lut_write && !path_rst_n && u_lut.count_reg == 3'd4);
      cover_pulse_write: cover (|u_pulse.ram_we);
      cover_pulse_refused: cover (s_pulse_rsp_valid && s_pulse_rsp_err && u_pulse.op_write_reg && !u_pulse.op_err_reg);
    end
  end

  reg past_valid;

  always @(posedge clk) past_valid <= rst_n;

endmodule
