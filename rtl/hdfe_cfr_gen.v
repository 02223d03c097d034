`include "hdfe_defs.vh"

module hdfe_cfr_gen (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    adv,
    input  wire                    s_alloc,
    input  wire [`HDFE_CPLX_W-1:0] s_excess,
    input  wire                    s_bank,
    input  wire [             7:0] s_first,
    input  wire [             7:0] s_last,
    input  wire                    fetch_grant,
    input  wire                    fill_valid,
    input  wire [           255:0] fill_data,
    output wire                    busy,
    output wire                    bank,
    output wire                    fetch_req,
    output wire [             4:0] fetch_word,
    output wire [            17:0] m_corr_i,
    output wire [            17:0] m_corr_q
);

  localparam SW = `HDFE_SAMPLE_W;
  localparam TAP_W = `HDFE_CPLX_W;
  localparam WORD_W = 8 * TAP_W;
  // tap 0 reaches the tap register 33 advances after the allocation, which
  // leaves time for the first two fetches
  localparam signed [9:0] START_INDEX = -10'sd32;

  reg                     busy_reg;
  reg                     bank_reg;
  reg        [       7:0] first_reg;
  reg        [       7:0] last_reg;
  reg signed [       9:0] index_reg;
  reg signed [    SW-1:0] excess_i_reg;
  reg signed [    SW-1:0] excess_q_reg;
  reg        [       5:0] fetch_reg;
  reg        [WORD_W-1:0] word0_reg;
  reg        [WORD_W-1:0] word1_reg;
  reg        [       1:0] valid_reg;
  reg        [       1:0] valid_next;
  reg                     fill_entry_reg;

  reg signed [    SW-1:0] tap_i_reg;
  reg signed [    SW-1:0] tap_q_reg;
  reg signed [      31:0] ii_reg;
  reg signed [      31:0] qq_reg;
  reg signed [      31:0] iq_reg;
  reg signed [      31:0] qi_reg;
  // bits below the rounding bit are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [      32:0] re_reg;
  reg signed [      32:0] im_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [      17:0] corr_i_reg;
  reg        [      17:0] corr_q_reg;

  wire                    in_range;
  wire                    entry;
  wire       [       2:0] lane;
  wire       [WORD_W-1:0] word;
  wire       [ TAP_W-1:0] tap;
  wire                    load;
  wire                    last_tap;
  wire                    release_entry;
  wire                    fetch_more;
  wire                    entry_free;

  // tap selection
  assign in_range = busy_reg && (index_reg >= $signed(
      {2'b00, first_reg}
  )) && (index_reg <= $signed(
      {2'b00, last_reg}
  ));
  assign entry = index_reg[3];
  assign lane = index_reg[2:0];
  assign word = entry ? word1_reg : word0_reg;
  assign tap = word[TAP_W*lane+:TAP_W];
  assign load = adv & in_range;
  assign last_tap = (index_reg[7:0] == last_reg);
  assign release_entry = load & ((lane == 3'd7) | last_tap);

  // prefetch into the entry that the word after next will use
  assign fetch_more = busy_reg & (fetch_reg <= {1'b0, last_reg[7:3]});
  assign entry_free = ~valid_reg[fetch_reg[0]] | (release_entry & (entry == fetch_reg[0]));
  assign fetch_req = fetch_more & entry_free;
  assign fetch_word = fetch_reg[4:0];

  always @(*) begin
    valid_next = valid_reg;
    if (release_entry) begin
      valid_next[entry] = 1'b0;
    end
    if (fill_valid) begin
      valid_next[fill_entry_reg] = 1'b1;
    end
    if (s_alloc) begin
      valid_next = 2'b00;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      valid_reg <= 2'b00;
      fetch_reg <= 6'd0;
    end else begin
      valid_reg <= valid_next;
      if (s_alloc) begin
        busy_reg  <= 1'b1;
        fetch_reg <= {1'b0, s_first[7:3]};
      end else begin
        if (load && last_tap) begin
          busy_reg <= 1'b0;
        end
        if (fetch_grant) begin
          fetch_reg <= fetch_reg + 6'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (s_alloc) begin
      bank_reg     <= s_bank;
      first_reg    <= s_first;
      last_reg     <= s_last;
      excess_i_reg <= s_excess[SW-1:0];
      excess_q_reg <= s_excess[2*SW-1:SW];
    end
    if (adv) begin
      index_reg <= s_alloc ? START_INDEX : index_reg + 10'sd1;
    end
    if (fetch_grant) begin
      fill_entry_reg <= fetch_reg[0];
    end
    if (fill_valid && !fill_entry_reg) begin
      word0_reg <= fill_data;
    end
    if (fill_valid && fill_entry_reg) begin
      word1_reg <= fill_data;
    end
  end

  // scaled tap, one product per register stage
  always @(posedge clk) begin
    if (adv) begin
      tap_i_reg  <= load ? tap[SW-1:0] : {SW{1'b0}};
      tap_q_reg  <= load ? tap[2*SW-1:SW] : {SW{1'b0}};
      ii_reg     <= excess_i_reg * tap_i_reg;
      qq_reg     <= excess_q_reg * tap_q_reg;
      iq_reg     <= excess_i_reg * tap_q_reg;
      qi_reg     <= excess_q_reg * tap_i_reg;
      re_reg     <= {ii_reg[31], ii_reg} - {qq_reg[31], qq_reg};
      im_reg     <= {iq_reg[31], iq_reg} + {qi_reg[31], qi_reg};
      corr_i_reg <= re_reg[32:15] + {17'd0, re_reg[14]};
      corr_q_reg <= im_reg[32:15] + {17'd0, im_reg[14]};
    end
  end

  assign busy = busy_reg;
  assign bank = bank_reg;
  assign m_corr_i = corr_i_reg;
  assign m_corr_q = corr_q_reg;

endmodule
