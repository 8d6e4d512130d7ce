package pg_scoreboard_pkg;

  import pg_model_pkg::*;
  import pg_tb_pkg::*;

  // comparisons of what the cluster did with the model, kept in one class so that every
  // test calls the same code
  class pg_scoreboard;
    int num_cores;
    int num_regs;
    bit [63:0] skip_regs[OBSERVED_CORES];
    bit [7:0] skip_preds[OBSERVED_CORES];
    bit [3:0] skip_accs[OBSERVED_CORES];
    bit skip_ext_line[bit [27:0]];

    function new(int cores, int registers);
      num_cores = cores;
      num_regs = registers;
      for (int core = 0; core < OBSERVED_CORES; core++) begin
        skip_regs[core] = '0;
        skip_preds[core] = '0;
        skip_accs[core] = '0;
      end
    endfunction

    // register, predicate and accumulator writes, destination by destination, in order
    function void compare_destinations(pg_cluster_model model);
      for (int core = 0; core < num_cores; core++) begin
        for (int r = 0; r < OBSERVED_REGS; r++) begin
          int expected_count;
          int seen_count;
          int mismatch;
          if (r < num_regs && skip_regs[core][r]) continue;
          expected_count = (r < num_regs) ? model.reg_writes[core][r].size() : 0;
          seen_count = observed_regs[core][r].size();
          if (expected_count == 0 && seen_count == 0) continue;
          mismatch = -1;
          for (int index = 0; index < expected_count && index < seen_count; index++) begin
            if (model.reg_write_known[core][r][index] &&
                model.reg_writes[core][r][index] != observed_regs[core][r][index]) begin
              mismatch = index;
              break;
            end
          end
          if (mismatch >= 0)
            fail($sformatf("core %0d r%0d: write %0d of %0d is 0x%08h, model 0x%08h", core, r, mismatch,
                           expected_count, observed_regs[core][r][mismatch], model.reg_writes[core][r][mismatch]));
          else
            check(expected_count == seen_count,
                  $sformatf("core %0d r%0d: %0d writes seen, model %0d%s", core, r, seen_count, expected_count,
                            seen_count > 0 ? $sformatf(" (last 0x%08h)", observed_regs[core][r][seen_count-1]) : ""));
        end
        for (int p = 0; p < 8; p++) begin
          if (skip_preds[core][p]) continue;
          if (model.pred_writes[core][p].size() == 0 && observed_preds[core][p].size() == 0) continue;
          check(model.pred_writes[core][p] == observed_preds[core][p],
                $sformatf("core %0d p%0d: writes %p, model %p", core, p, observed_preds[core][p],
                          model.pred_writes[core][p]));
        end
        for (int a = 0; a < 4; a++) begin
          if (skip_accs[core][a]) continue;
          if (model.acc_writes[core][a].size() == 0 && observed_accs[core][a].size() == 0) continue;
          check(model.acc_writes[core][a] == observed_accs[core][a],
                $sformatf("core %0d a%0d: %0d writes %p, model %0d writes %p", core, a,
                          observed_accs[core][a].size(), observed_accs[core][a], model.acc_writes[core][a].size(),
                          model.acc_writes[core][a]));
        end
      end
    endfunction

    static function bit [127:0] strobe_bytes(bit [15:0] strb);
      bit [127:0] mask;
      for (int lane = 0; lane < 16; lane++) mask[8*lane+:8] = {8{strb[lane]}};
      return mask;
    endfunction

    // AXI write beats per ID, in order
    function void compare_axi_writes(pg_cluster_model model, ref axi_beat_t log[$]);
      for (int id = 0; id < 32; id++) begin
        axi_beat_t seen[$];
        int expected_count;
        bit same;
        foreach (log[index]) if (log[index].id == id) seen.push_back(log[index]);
        expected_count = model.axi_writes[id].size();
        if (expected_count == 0 && seen.size() == 0) continue;
        same = (expected_count == seen.size());
        for (int index = 0; index < expected_count && index < seen.size(); index++) begin
          axi_write_t expected;
          bit [127:0] mask;
          expected = model.axi_writes[id][index];
          mask = strobe_bytes(expected.strb);
          if (expected.addr != seen[index].addr || expected.strb != seen[index].strb ||
              (expected.data & mask) != (seen[index].data & mask)) begin
            fail($sformatf("axi id %0d beat %0d: 0x%08h strb 0x%04h data 0x%032h, model 0x%08h strb 0x%04h data 0x%032h",
                           id, index, seen[index].addr, seen[index].strb,
                           seen[index].data & strobe_bytes(seen[index].strb), expected.addr, expected.strb,
                           expected.data & mask));
            same = 0;
            break;
          end
        end
        if (same) check(1, "");
        else if (expected_count != seen.size())
          fail($sformatf("axi id %0d: %0d write beats seen, model %0d", id, seen.size(), expected_count));
      end
    endfunction

    // every line that the memory model holds
    function void compare_ext_memory(pg_cluster_model model, ref bit [127:0] lines[bit [27:0]]);
      int wrong;
      wrong = 0;
      foreach (lines[line]) begin
        if (skip_ext_line.exists(line)) continue;
        for (int word = 0; word < 4; word++) begin
          bit [31:0] addr;
          bit [31:0] held;
          addr = {line, 4'h0} + 32'(4 * word);
          held = lines[line][32*word+:32];
          if (held != model.ext_read32(addr)) begin
            if (wrong < 8)
              fail($sformatf("external memory 0x%08h holds 0x%08h, model 0x%08h", addr, held, model.ext_read32(addr)));
            wrong++;
          end
        end
      end
      check(wrong == 0, $sformatf("external memory: %0d words differ from the model", wrong));
    endfunction
  endclass

endpackage
