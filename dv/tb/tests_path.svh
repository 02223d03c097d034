  // one-beat LUT writes to the idle bank while a flip lands and the path is
  // reset a cycle or a few after it; each round moves the landing by a cycle
  task automatic path_test_flip_write();
    int ant;
    int rounds;
    ant = obs_arg("ANT", 0);
    rounds = obs_arg("ROUNDS", 32);
    wait_cycles(600);
    for (int round = 0; round < rounds; round++) begin
      logic [31:0] status;
      logic [127:0] word;
      logic [127:0] seen[$];
      logic [23:0] addr;
      logic [31:0] epoch;
      logic [31:0] after;
      logic [31:0] irq;
      logic [31:0] unused;
      bit stop;
      bit taken;
      bit refused;
      int idle;
      apb_write(`HDFE_REG_IRQ_STATUS, 32'hffff_ffff);
      obs_read(ant_reg(ant, `HDFE_ANT_EPOCH), epoch);
      obs_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), status);
      idle = status[4] ? 0 : 1;
      addr = ctrl_lut_addr(ant, idle, round % NUM_LUT);
      word = {4{16'(round), 16'h4000 - 16'(round)}};
      stop = 1'b0;
      taken = 1'b0;
      refused = 1'b0;
      pause(ant);
      fork
        begin
          while (!stop) begin
            logic [127:0] beat[$];
            logic [15:0] strb[$];
            logic [1:0] resp;
            beat = {word};
            strb = {16'hffff};
            u_axi.write_raw(addr, beat, strb, `HDFE_AXI_SIZE_FULL, `HDFE_AXI_BURST_INCR, resp);
            if (resp == RESP_OKAY) taken = 1'b1;
            else if (resp != RESP_SLVERR) fail($sformatf("round %0d: LUT write answered %s", round, resp_name(resp)));
          end
        end
        begin
          wait_cycles(3 + round % 5);
          fork
            // a flip request that meets a write the port holds is refused with pslverr
            begin
              u_apb.access(1'b1, ant_reg(ant, `HDFE_ANT_COMMIT_CTRL), obs_commit_word(`HDFE_MODE_SAMPLE, 1'b1),
                           4'hf, unused, refused);
              apb_write(`HDFE_REG_SOFT_RESET, 32'h1 << ant);
            end
            begin
              wait_cycles(round / 5 % 4);
              step(ant, 1);
            end
          join
          wait_cycles(16);
          stop = 1'b1;
        end
      join
      apb_write(`HDFE_REG_SOFT_RESET, 32'h0);
      stream(ant, 1'b1);
      obs_wait_idle(ant);
      log_event("path_flip_write", $sformatf("%0d %0d %0d %0d", round, idle, taken, refused));
      // the reset counts once in EPOCH, and a flip that lands before it once more
      // and toggles the bank; a reset that comes first drops the request
      obs_read(ant_reg(ant, `HDFE_ANT_EPOCH), after);
      obs_read(ant_reg(ant, `HDFE_ANT_COMMIT_STAT), status);
      obs_read(`HDFE_REG_IRQ_STATUS, irq);
      if (refused && (after != epoch + 1 || status[4] != !idle || !irq[`HDFE_IRQ_FLIPREF_LSB+ant]))
        fail($sformatf("round %0d: refused flip request, EPOCH %0d -> %0d, bank %0d, IRQ_STATUS %08h", round,
                       epoch, after, status[4], irq));
      if (!refused && !(after == epoch + 2 && status[4] == idle) && !(after == epoch + 1 && status[4] != idle))
        fail($sformatf("round %0d: flip request taken, EPOCH %0d -> %0d, bank %0d", round, epoch, after, status[4]));
      // a beat answered OKAY wrote its word, and a refused one nothing
      u_axi.read(addr, 1, RESP_OKAY, seen);
      if (seen.size() == 1 && (seen[0] === word) != taken)
        fail($sformatf("round %0d: LUT %0d of bank %0d reads %032h after %s", round, round % NUM_LUT, idle,
                       seen[0], taken ? "an accepted write" : "refused writes only"));
    end
  endtask

  task automatic path_dispatch(input string name, output bit found);
    found = 1'b1;
    case (name)
      "path_flip_write": path_test_flip_write();
      default: found = 1'b0;
    endcase
  endtask
