// script mode, one operation a line

function automatic void split_words(input string line, output string words[$]);
  string word;
  byte   c;
  words = {};
  word  = "";
  for (int i = 0; i < line.len(); i++) begin
    c = line[i];
    if (c == "#") break;
    if (c == " " || c == "\t" || c == 8'd10 || c == 8'd13) begin
      if (word.len() > 0) words.push_back(word);
      word = "";
    end else begin
      word = {word, string'(c)};
    end
  end
  if (word.len() > 0) words.push_back(word);
endfunction

function automatic bit parse_number(input string text, output longint value);
  bit  negative;
  int  first;
  int  base;
  int  digit;
  byte c;
  value = 0;
  if (text == "OKAY") return 1'b1;
  if (text == "SLVERR") begin
    value = 2;
    return 1'b1;
  end
  if (text == "DECERR") begin
    value = 3;
    return 1'b1;
  end
  negative = text.len() > 0 && text[0] == "-";
  first = negative ? 1 : 0;
  base = 10;
  if (text.len() > first + 2 && text[first] == "0" && (text[first+1] == "x" || text[first+1] == "X"))
    begin
    base = 16;
    first += 2;
  end
  if (first >= text.len()) return 1'b0;
  for (int i = first; i < text.len(); i++) begin
    c = text[i];
    if (c == "_") continue;
    if (c >= "0" && c <= "9") digit = c - "0";
    else if (base == 16 && c >= "a" && c <= "f") digit = c - "a" + 10;
    else if (base == 16 && c >= "A" && c <= "F") digit = c - "A" + 10;
    else return 1'b0;
    value = value * base + digit;
  end
  if (negative) value = -value;
  return 1'b1;
endfunction

task automatic run_script(input string path);
  int fd;
  int line_number;
  string line;
  string words[$];
  longint arg[8];
  string op;
  bit ok;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open script %s", path));
    return;
  end
  line_number = 0;
  while (!$feof(
      fd
  )) begin
    line = "";
    if ($fgets(line, fd) == 0) break;
    line_number++;
    split_words(line, words);
    if (words.size() == 0) continue;
    op = words[0];
    ok = 1'b1;
    foreach (arg[i]) arg[i] = 0;
    if (op != "mark" && !(op == "axi_w" || op == "axi_r"))
      for (int i = 1; i < words.size() && i <= 8; i++)
      if (!parse_number(words[i], arg[i-1])) ok = 1'b0;
    if (op == "axi_w" || op == "axi_r") begin
      ok = words.size() == 5 && parse_number(words[1], arg[0]) && parse_number(words[2], arg[1]) &&
          parse_number(words[4], arg[3]);
    end
    if (!ok) begin
      fail($sformatf("script line %0d: cannot parse '%s'", line_number, line));
      break;
    end
    if (op == "end") break;
    script_op(op, words, arg, line_number);
  end
  $fclose(fd);
endtask

task automatic script_op(input string op, input string words[$], input longint arg[8],
                         input int line_number);
  int count;
  count = words.size() - 1;
  case (op)
    "apb_w": begin
      if (count < 2) fail($sformatf("script line %0d: apb_w ADDR DATA [ERR [STRB]]", line_number));
      else
        apb_write(16'(arg[0]), 32'(arg[1]), count > 3 ? 4'(arg[3]) : 4'hf,
                  count > 2 && arg[2] != 0);
    end
    "apb_r": begin
      if (count < 3) fail($sformatf("script line %0d: apb_r ADDR EXP MASK [ERR]", line_number));
      else apb_check(16'(arg[0]), 32'(arg[1]), 32'(arg[2]), count > 3 && arg[3] != 0);
    end
    "apb_poll": begin
      if (count < 4)
        fail($sformatf("script line %0d: apb_poll ADDR EXP MASK MAXCYCLES", line_number));
      else apb_poll(16'(arg[0]), 32'(arg[1]), 32'(arg[2]), arg[3]);
    end
    "axi_w": script_axi_write(24'(arg[0]), int'(arg[1]), words[3], 2'(arg[3]));
    "axi_r": script_axi_read(24'(arg[0]), int'(arg[1]), words[3], 2'(arg[3]));
    "axi_w1": begin
      if (count < 4) fail($sformatf("script line %0d: axi_w1 ADDR DATA STRB RESP", line_number));
      else script_axi_write1(24'(arg[0]), words[2], 16'(arg[2]), 2'(arg[3]));
    end
    "axi_r1": begin
      if (count < 3) fail($sformatf("script line %0d: axi_r1 ADDR EXP RESP", line_number));
      else script_axi_read1(24'(arg[0]), words[2], 2'(arg[2]));
    end
    "wait": wait_cycles(arg[0]);
    "wait_acc": wait_acc(int'(arg[0]), arg[1]);
    "wait_dac": wait_dac(int'(arg[0]), arg[1]);
    "stream": begin
      if (arg[1] != 0) stream(int'(arg[0]), 1'b1);
      else pause(int'(arg[0]));
    end
    "step": step(int'(arg[0]), arg[1]);
    "gap": set_gap(int'(arg[0]), int'(arg[1]));
    "bp": set_stall(int'(arg[0]), int'(arg[1]));
    "time_jump": u_timing.jump(arg[0]);
    "time_hold": u_timing.hold(arg[0]);
    "slot": u_timing.set_slot(arg[0], arg[1]);
    "reset_pulse": reset_pulse(int'(arg[0]));
    "apb_log": begin
      if (count < 1) fail($sformatf("script line %0d: apb_log ADDR", line_number));
      else script_apb_log(16'(arg[0]));
    end
    "slot_sync": begin
      if (count < 4)
        fail($sformatf("script line %0d: slot_sync ANT PERIOD LEAD INDEX", line_number));
      else script_slot_sync(int'(arg[0]), arg[1], arg[2], arg[3]);
    end
    "tag_rel": begin
      if (count < 2) fail($sformatf("script line %0d: tag_rel ANT LEAD", line_number));
      else script_tag_rel(int'(arg[0]), arg[1]);
    end
    "apb_w_at_dac": begin
      if (count < 4) fail($sformatf("script line %0d: apb_w_at_dac ANT BEAT ADDR DATA", line_number));
      else script_apb_w_at_dac(int'(arg[0]), arg[1], 16'(arg[2]), 32'(arg[3]));
    end
    "mark": begin
      string text;
      text = "";
      for (int i = 1; i < words.size(); i++) text = {text, i > 1 ? " " : "", words[i]};
      mark(text);
    end
    default: fail($sformatf("script line %0d: unknown operation %s", line_number, op));
  endcase
  if (op inside {"stream", "step", "gap", "bp", "wait_acc", "wait_dac", "slot_sync", "tag_rel",
                 "apb_w_at_dac"} &&
      arg[0] >= NUM_ANT)
    fail($sformatf("script line %0d: antenna %0d beyond NUM_ANT", line_number, arg[0]));
endtask

// 128-bit values do not fit the number parser
function automatic logic [127:0] parse_wide(input string text);
  logic [127:0] value;
  byte c;
  int first;
  value = '0;
  first = (text.len() > 2 && text[0] == "0" && (text[1] == "x" || text[1] == "X")) ? 2 : 0;
  for (int i = first; i < text.len(); i++) begin
    c = text[i];
    if (c == "_") continue;
    if (c >= "0" && c <= "9") value = {value[123:0], 4'(c - "0")};
    else if (c >= "a" && c <= "f") value = {value[123:0], 4'(c - "a" + 10)};
    else if (c >= "A" && c <= "F") value = {value[123:0], 4'(c - "A" + 10)};
  end
  return value;
endfunction

task automatic script_axi_write(input logic [23:0] addr, input int beats, input string path,
                                input logic [1:0] expect_resp);
  int fd;
  logic [127:0] beat;
  logic [127:0] data[$];
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  data = {};
  while (data.size() < beats && $fscanf(fd, "%h\n", beat) == 1) data.push_back(beat);
  $fclose(fd);
  if (data.size() != beats) begin
    fail($sformatf("%s holds %0d beats, %0d wanted", path, data.size(), beats));
    return;
  end
  u_axi.write_full(addr, data, expect_resp);
  log_event("axi_w", $sformatf("0x%06h %0d", addr, beats));
endtask

task automatic script_axi_read(input logic [23:0] addr, input int beats, input string path,
                               input logic [1:0] expect_resp);
  int fd;
  logic [127:0] data[$];
  u_axi.read(addr, beats, expect_resp, data);
  log_event("axi_r", $sformatf("0x%06h %0d", addr, beats));
  fd = $fopen(path, "w");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    return;
  end
  foreach (data[i]) $fdisplay(fd, "%032h", data[i]);
  $fclose(fd);
endtask

task automatic script_axi_write1(input logic [23:0] addr, input string data,
                                 input logic [15:0] strb, input logic [1:0] expect_resp);
  u_axi.write1(addr, parse_wide(data), strb, expect_resp);
  log_event("axi_w", $sformatf("0x%06h 1", addr));
endtask

task automatic script_axi_read1(input logic [23:0] addr, input string expected,
                                input logic [1:0] expect_resp);
  u_axi.read1(addr, parse_wide(expected), expect_resp);
  log_event("axi_r", $sformatf("0x%06h 1", addr));
endtask

// the value goes to the event log, logged in the cycle the read completes
task automatic script_apb_log(input logic [15:0] addr);
  logic [31:0] data;
  bit err;
  apb_read(addr, data, err);
  log_event("apb_r", $sformatf("0x%04h 0x%08h %0d", addr, data, err));
endtask

// a strobe lead cycles ahead of the cycle that accepts sample index, for a
// source that runs at full rate from now on
task automatic script_slot_sync(input int ant, input longint period, input longint lead,
                                input longint index);
  longint first;
  @(posedge clk);
  first = longint'(accepted_time[ant]) + index - (accepted[ant] - 1) - lead;
  u_timing.set_slot(period, ((first % period) + period) % period);
  log_event("slot", $sformatf("%0d %0d", period, ((first % period) + period) % period));
endtask

// tag of the antenna lead cycles after the current time count
task automatic script_tag_rel(input int ant, input longint lead);
  logic [63:0] tag;
  tag = time_count + 64'(lead);
  log_event("tag", $sformatf("%0d %016h", ant, tag));
  apb_write(ant_reg(ant, `HDFE_ANT_TAG_LO), tag[31:0]);
  apb_write(ant_reg(ant, `HDFE_ANT_TAG_HI), tag[63:32]);
endtask
