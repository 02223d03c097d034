`include "hdfe_defs.vh"

module hdfe_lut_builder #(
    parameter integer NUM_ANT  = 4,
    parameter integer NUM_LUT  = 12,
    parameter integer NUM_COEF = 40
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 abort,
    input  wire                                 start,
    input  wire [                          1:0] ant,
    input  wire [                         31:0] tag_epoch,
    input  wire                                 tag_bank,
    input  wire [        `HDFE_DPD_SCALE_W-1:0] scale,
    input  wire [               `HDFE_MU_W-1:0] mu,
    input  wire [          `HDFE_LIM_SAT_W-1:0] sat_limit,
    input  wire [NUM_COEF*`HDFE_COEF_MAP_W-1:0] coef_map,
    input  wire [               NUM_ANT*32-1:0] epoch,
    input  wire [                  NUM_ANT-1:0] act_bank,
    output wire                                 mat_re,
    output wire [         `HDFE_MAT_ADDR_W-1:0] mat_raddr,
    input  wire [        `HDFE_MAT_ENTRY_W-1:0] mat_rdata,
    output wire [                  NUM_ANT-1:0] m_lut_req_valid,
    input  wire [                  NUM_ANT-1:0] m_lut_req_ready,
    output wire                                 m_lut_req_write,
    output wire [                          8:0] m_lut_req_addr,
    output wire [         `HDFE_AXI_DATA_W-1:0] m_lut_req_wdata,
    input  wire [                  NUM_ANT-1:0] m_lut_rsp_valid,
    input  wire [ NUM_ANT*`HDFE_AXI_DATA_W-1:0] m_lut_rsp_rdata,
    input  wire [                  NUM_ANT-1:0] m_lut_rsp_err,
    output wire [                  NUM_ANT-1:0] flip_req,
    output wire [                         31:0] flip_epoch,
    output wire                                 flip_bank,
    output wire                                 done,
    output wire                                 built,
    output wire                                 stale,
    output wire                                 saturated,
    output wire [                         31:0] sat_count,
    output wire [                         31:0] cycles,
    output wire                                 busy,
    output wire                                 claim
);

  localparam MAP_W = `HDFE_COEF_MAP_W;
  localparam WORD_W = `HDFE_AXI_DATA_W;
  localparam integer ENTRY_TOP = `HDFE_LUT_ENTRIES - 1;
  localparam integer WORD_TOP = `HDFE_LUT_TABLE_WORDS - 1;
  localparam integer LUT_TOP = NUM_LUT - 1;
  localparam [5:0] ENTRY_LAST = ENTRY_TOP[5:0];
  localparam [3:0] WORD_LAST = WORD_TOP[3:0];
  localparam [3:0] LUT_LAST = LUT_TOP[3:0];

  localparam [1:0] KIND_TERM = 2'd0;
  localparam [1:0] KIND_DIFF = 2'd1;
  localparam [1:0] KIND_BLEND = 2'd2;

  localparam [3:0] CS_IDLE = 4'd0;
  localparam [3:0] CS_POW = 4'd1;
  localparam [3:0] CS_PICK = 4'd2;
  localparam [3:0] CS_LOAD = 4'd3;
  localparam [3:0] CS_TERM = 4'd4;
  localparam [3:0] CS_LIVE = 4'd5;
  localparam [3:0] CS_DIFF = 4'd6;
  localparam [3:0] CS_DIFF_DRAIN = 4'd7;
  localparam [3:0] CS_BLEND = 4'd8;
  localparam [3:0] CS_BLEND_DRAIN = 4'd9;
  localparam [3:0] CS_END = 4'd10;

  localparam [3:0] PS_IDLE = 4'd0;
  localparam [3:0] PS_FETCH = 4'd1;
  localparam [3:0] PS_FETCH_WAIT = 4'd2;
  localparam [3:0] PS_HOLD = 4'd3;
  localparam [3:0] PS_WRITE_READ = 4'd4;
  localparam [3:0] PS_WRITE = 4'd5;
  localparam [3:0] PS_WRITE_WAIT = 4'd6;
  localparam [3:0] PS_FINISH = 4'd7;

  reg [3:0] cs_reg;
  reg [3:0] ps_reg;
  reg run_reg;
  reg claim_reg;
  reg outstanding_reg;

  // run parameters
  reg [1:0] ant_reg;
  reg [31:0] tag_epoch_reg;
  reg tag_bank_reg;
  reg [`HDFE_MU_W-1:0] mu_reg;
  reg [`HDFE_LIM_SAT_W-1:0] sat_limit_reg;
  reg [NUM_COEF*MAP_W-1:0] coef_map_reg;

  always @(posedge clk) begin
    if (start) begin
      ant_reg       <= ant;
      tag_epoch_reg <= tag_epoch;
      tag_bank_reg  <= tag_bank;
      mu_reg        <= mu;
      sat_limit_reg <= sat_limit;
      coef_map_reg  <= coef_map;
    end
  end

  // the antenna being built
  reg [31:0] ant_epoch;
  reg ant_act_bank;
  reg ant_ready;
  reg ant_rsp_valid;
  reg ant_rsp_err;
  reg [WORD_W-1:0] ant_rsp_rdata;
  integer index;

  always @* begin
    ant_epoch     = 32'd0;
    ant_act_bank  = 1'b0;
    ant_ready     = 1'b0;
    ant_rsp_valid = 1'b0;
    ant_rsp_err   = 1'b0;
    ant_rsp_rdata = {WORD_W{1'b0}};
    for (index = 0; index < NUM_ANT; index = index + 1) begin
      if (ant_reg == index[1:0]) begin
        ant_epoch     = epoch[index*32+:32];
        ant_act_bank  = act_bank[index];
        ant_ready     = m_lut_req_ready[index];
        ant_rsp_valid = m_lut_rsp_valid[index];
        ant_rsp_err   = m_lut_rsp_err[index];
        ant_rsp_rdata = m_lut_rsp_rdata[index*WORD_W+:WORD_W];
      end
    end
  end

  // stale check up to the flip request, and the end of a run
  wire rsp_take = outstanding_reg & ant_rsp_valid;
  wire tag_moved = (ant_epoch != tag_epoch_reg) | (ant_act_bank != tag_bank_reg);
  wire stale_end = run_reg & (tag_moved | (rsp_take & ant_rsp_err));
  wire halt = ~rst_n | abort | stale_end;
  wire sat_over = (sat_limit_reg != 0) & (sat_count > {16'd0, sat_limit_reg});
  wire finish = (ps_reg == PS_FINISH) & ~halt;

  // power table and datapath
  wire pow_done;
  wire tab_rd_en;
  wire [2:0] tab_rd_power;
  wire [5:0] tab_rd_entry;
  wire [`HDFE_FP_W-1:0] tab_rd_data;
  wire dp_busy;
  wire [WORD_W-1:0] buf_rd_data;
  reg iss_valid;
  reg [1:0] iss_kind;
  reg [5:0] entry_reg;
  reg [2:0] power_reg;
  reg [`HDFE_MAT_ENTRY_W-1:0] coef_reg;
  reg have_terms_reg;
  reg ext_rd_en;
  reg ext_wr_en;
  reg [3:0] word_reg;

  hdfe_lut_builder_pow u_pow (
      .clk     (clk),
      .rst_n   (rst_n),
      .abort   (halt),
      .start   (start),
      .scale   (scale),
      .done    (pow_done),
      .rd_en   (tab_rd_en),
      .rd_power(tab_rd_power),
      .rd_entry(tab_rd_entry),
      .rd_data (tab_rd_data)
  );

  hdfe_lut_builder_dp u_dp (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (halt),
      .clear       (start),
      .iss_valid   (iss_valid),
      .iss_kind    (iss_kind),
      .iss_entry   (entry_reg),
      .iss_zero    (~have_terms_reg),
      .iss_power   (power_reg),
      .coef        (coef_reg),
      .mu          (mu_reg),
      .tab_rd_en   (tab_rd_en),
      .tab_rd_power(tab_rd_power),
      .tab_rd_entry(tab_rd_entry),
      .tab_rd_data (tab_rd_data),
      .ext_rd_en   (ext_rd_en),
      .ext_rd_addr (word_reg),
      .buf_rd_data (buf_rd_data),
      .ext_wr_en   (ext_wr_en),
      .ext_wr_addr (word_reg),
      .ext_wr_data (ant_rsp_rdata),
      .busy        (dp_busy),
      .sat_count   (sat_count)
  );

  // coefficients of the LUT being evaluated, lowest first
  reg [3:0] lut_reg;
  reg [NUM_COEF-1:0] remaining_reg;
  reg [5:0] pick_reg;
  reg [2:0] pick_power_reg;
  reg pick_any_reg;
  reg [NUM_COEF-1:0] match;
  reg [NUM_COEF-1:0] pending;
  reg [NUM_COEF-1:0] picked;
  reg [5:0] pick;
  reg [2:0] pick_power;

  wire in_pick = cs_reg == CS_PICK;
  wire stream_last = entry_reg == ENTRY_LAST;

  // The first pick of a LUT is found while the power fill or the previous
  // blend drains, so the matrix read in CS_PICK comes straight from flops.
  wire seek = (cs_reg == CS_POW) | (cs_reg == CS_BLEND_DRAIN);
  wire [3:0] seek_lut = (cs_reg == CS_POW) ? 4'd0 : lut_reg + 4'd1;

  always @* begin
    for (index = 0; index < NUM_COEF; index = index + 1) begin
      match[index] = coef_map_reg[index*MAP_W+:`HDFE_COEF_LUT_W] == seek_lut;
    end
    pending = seek ? match : remaining_reg;
    pick = 6'd0;
    pick_power = 3'd0;
    picked = {NUM_COEF{1'b0}};
    for (index = NUM_COEF - 1; index >= 0; index = index - 1) begin
      if (pending[index]) begin
        pick = index[5:0];
        pick_power = coef_map_reg[index*MAP_W+`HDFE_COEF_POW_LSB+:`HDFE_COEF_POW_W];
        picked = {NUM_COEF{1'b0}};
        picked[index] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (seek || in_pick) begin
      remaining_reg  <= pending & ~picked;
      pick_reg       <= pick;
      pick_power_reg <= pick_power;
      pick_any_reg   <= |pending;
    end
  end

  assign mat_re    = in_pick & pick_any_reg & rst_n & ~abort;
  assign mat_raddr = `HDFE_MAT_COEF_BASE | {5'd0, pick_reg};

  always @* begin
    iss_valid = ~halt & ((cs_reg == CS_TERM) | (cs_reg == CS_DIFF) | (cs_reg == CS_BLEND));
    case (cs_reg)
      CS_DIFF:  iss_kind = KIND_DIFF;
      CS_BLEND: iss_kind = KIND_BLEND;
      default:  iss_kind = KIND_TERM;
    endcase
  end

  // compute sequence
  reg  fetched_reg;
  reg  results_reg;
  wire fetch_end = (ps_reg == PS_FETCH_WAIT) & rsp_take & (word_reg == WORD_LAST);
  wire write_end = (ps_reg == PS_WRITE_WAIT) & rsp_take & (word_reg == WORD_LAST);
  wire results_ready = (cs_reg == CS_BLEND_DRAIN) & ~dp_busy;

  always @(posedge clk) begin
    if (!rst_n || halt) begin
      cs_reg      <= CS_IDLE;
      fetched_reg <= 1'b0;
      results_reg <= 1'b0;
    end else begin
      if (fetch_end) fetched_reg <= 1'b1;
      if (results_ready) results_reg <= 1'b1;
      if (write_end) results_reg <= 1'b0;
      case (cs_reg)
        CS_IDLE: begin
          if (start) cs_reg <= CS_POW;
        end
        CS_POW: begin
          if (pow_done) cs_reg <= CS_PICK;
        end
        CS_PICK: cs_reg <= pick_any_reg ? CS_LOAD : CS_LIVE;
        CS_LOAD: cs_reg <= CS_TERM;
        CS_TERM: begin
          if (stream_last) cs_reg <= CS_PICK;
        end
        CS_LIVE: begin
          if (fetched_reg) begin
            cs_reg      <= CS_DIFF;
            fetched_reg <= 1'b0;
          end
        end
        CS_DIFF: begin
          if (stream_last) cs_reg <= CS_DIFF_DRAIN;
        end
        CS_DIFF_DRAIN: begin
          if (!dp_busy) cs_reg <= CS_BLEND;
        end
        CS_BLEND: begin
          if (stream_last) cs_reg <= CS_BLEND_DRAIN;
        end
        CS_BLEND_DRAIN: begin
          if (!dp_busy) cs_reg <= (lut_reg == LUT_LAST) ? CS_END : CS_PICK;
        end
        CS_END:  cs_reg <= CS_END;
        default: cs_reg <= CS_IDLE;
      endcase
      if (finish) cs_reg <= CS_IDLE;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      lut_reg        <= 4'd0;
      have_terms_reg <= 1'b0;
    end else if (results_ready && lut_reg != LUT_LAST) begin
      lut_reg        <= lut_reg + 4'd1;
      have_terms_reg <= 1'b0;
    end
    if (in_pick && pick_any_reg) power_reg <= pick_power_reg;
    if (cs_reg == CS_LOAD) coef_reg <= mat_rdata;
    if (cs_reg == CS_TERM && stream_last) have_terms_reg <= 1'b1;
    if (cs_reg == CS_LOAD || cs_reg == CS_LIVE || cs_reg == CS_DIFF_DRAIN) begin
      entry_reg <= 6'd0;
    end else if (iss_valid) begin
      entry_reg <= entry_reg + 6'd1;
    end
  end

  // port sequence
  reg [3:0] port_lut_reg;
  reg req_valid;
  reg req_write;
  reg done_reg;
  reg built_reg;
  reg stale_reg;
  reg saturated_reg;
  reg flip_req_reg;

  always @* begin
    req_valid = ~halt & ~outstanding_reg & ((ps_reg == PS_FETCH) | (ps_reg == PS_WRITE));
    req_write = ps_reg == PS_WRITE;
    ext_rd_en = ps_reg == PS_WRITE_READ;
    ext_wr_en = (ps_reg == PS_FETCH_WAIT) & rsp_take & ~ant_rsp_err;
  end

  wire req_accept = req_valid & ant_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      ps_reg          <= PS_IDLE;
      run_reg         <= 1'b0;
      claim_reg       <= 1'b0;
      outstanding_reg <= 1'b0;
      done_reg        <= 1'b0;
      flip_req_reg    <= 1'b0;
    end else begin
      done_reg     <= 1'b0;
      flip_req_reg <= 1'b0;
      if (req_accept) outstanding_reg <= 1'b1;
      else if (ant_rsp_valid) outstanding_reg <= 1'b0;

      if (abort) begin
        ps_reg    <= PS_IDLE;
        run_reg   <= 1'b0;
        claim_reg <= 1'b0;
      end else if (stale_end) begin
        ps_reg    <= PS_IDLE;
        run_reg   <= 1'b0;
        claim_reg <= 1'b0;
        done_reg  <= 1'b1;
      end else begin
        case (ps_reg)
          PS_IDLE: begin
            claim_reg <= 1'b0;
            if (start) begin
              ps_reg  <= PS_FETCH;
              run_reg <= 1'b1;
            end
          end
          PS_FETCH: begin
            if (req_accept) ps_reg <= PS_FETCH_WAIT;
          end
          PS_FETCH_WAIT: begin
            if (fetch_end) ps_reg <= PS_HOLD;
            else if (rsp_take) ps_reg <= PS_FETCH;
          end
          PS_HOLD: begin
            if (results_reg) begin
              ps_reg    <= PS_WRITE_READ;
              claim_reg <= 1'b1;
            end
          end
          PS_WRITE_READ: ps_reg <= PS_WRITE;
          PS_WRITE: begin
            if (req_accept) ps_reg <= PS_WRITE_WAIT;
          end
          PS_WRITE_WAIT: begin
            if (write_end) ps_reg <= (port_lut_reg == LUT_LAST) ? PS_FINISH : PS_FETCH;
            else if (rsp_take) ps_reg <= PS_WRITE_READ;
          end
          // The claim stays up through the request cycle, after which the
          // controller's claim of the antenna protects the bank.
          PS_FINISH: begin
            ps_reg   <= PS_IDLE;
            run_reg  <= 1'b0;
            done_reg <= 1'b1;
            if (sat_over) claim_reg <= 1'b0;
            else flip_req_reg <= 1'b1;
          end
          default:       ps_reg <= PS_IDLE;
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      port_lut_reg <= 4'd0;
      word_reg     <= 4'd0;
    end else if (rsp_take) begin
      word_reg <= word_reg + 4'd1;
      if (write_end) port_lut_reg <= port_lut_reg + 4'd1;
    end
  end

  // results
  reg [31:0] cycles_reg;
  wire req_moved = flip_req_reg & tag_moved & ~abort;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      built_reg     <= 1'b0;
      stale_reg     <= 1'b0;
      saturated_reg <= 1'b0;
      cycles_reg    <= 32'd0;
    end else begin
      if (run_reg) cycles_reg <= cycles_reg + 32'd1;
      if (!abort && stale_end) stale_reg <= 1'b1;

      // a tag move in the request's own cycle withdraws the flip
      if (req_moved) begin
        built_reg <= 1'b0;
        stale_reg <= 1'b1;
      end

      if (finish) begin
        built_reg     <= ~sat_over;
        saturated_reg <= sat_over;
      end
    end
  end

  // Each port's valid is gated by the tag compare of its own antenna, which
  // keeps the antenna select off the path from epoch to the port. A response
  // error cannot stop a request here, because none is asked while one is
  // outstanding.
  wire asking = run_reg & ~outstanding_reg & ((ps_reg == PS_FETCH) | (ps_reg == PS_WRITE));

  genvar slot;
  generate
    for (slot = 0; slot < NUM_ANT; slot = slot + 1) begin : g_ant
      wire slot_moved = (epoch[slot*32+:32] != tag_epoch_reg) | (act_bank[slot] != tag_bank_reg);
      assign m_lut_req_valid[slot] = asking & (ant_reg == slot) & rst_n & ~abort & ~slot_moved;
      assign flip_req[slot] = flip_req_reg & (ant_reg == slot) & rst_n & ~abort & ~slot_moved;
    end
  endgenerate

  assign m_lut_req_write = req_write;
  assign m_lut_req_addr  = {req_write ^ tag_bank_reg, port_lut_reg, word_reg};
  assign m_lut_req_wdata = buf_rd_data;
  assign flip_epoch      = tag_epoch_reg;
  assign flip_bank       = tag_bank_reg;
  assign done            = done_reg & rst_n & ~abort;
  assign built           = built_reg & ~req_moved;
  assign stale           = stale_reg | req_moved;
  assign saturated       = saturated_reg;
  assign cycles          = cycles_reg;
  assign busy            = run_reg | outstanding_reg;
  assign claim           = claim_reg;

endmodule
