  // data TCM words and register offsets of the review cases
  localparam int REVIEW_FLAG = 'h3000;
  localparam int REVIEW_REACHED = 'h3004;
  localparam int REVIEW_DUMMY = 'h3100;
  localparam int REVIEW_RELEASED = 100;
  localparam int REVIEW_REG_REPAIR_CFG = 'h028;
  localparam int REVIEW_REG_TASK_STATE = 'h240;
  localparam bit [31:0] REVIEW_RECORD_MARKER = 32'h5044_5200;

  // r2 flag base, r3 polled flag, r4 stage number, p1 poll predicate
  localparam int REVIEW_FLAG_BASE = 2;
  localparam int REVIEW_POLLED = 3;
  localparam int REVIEW_STAGE = 4;
  localparam int REVIEW_POLL_PRED = 1;

  // race words and trial counts of the merge case
  localparam bit [31:0] REVIEW_OLD_WORD = 32'h4433_2211;
  localparam bit [31:0] REVIEW_EXT_WORD = 32'h8877_6655;
  localparam bit [31:0] REVIEW_MERGED_WORD = 32'h8877_66AA;
  localparam bit [31:0] REVIEW_LOST_WORD = 32'h4433_22AA;
  localparam int REVIEW_CORE_RACE = 'h1000;
  localparam int REVIEW_HOST_RACE = 'h1800;
  localparam int REVIEW_SUBWORD = 'h1E00;
  localparam int REVIEW_CORE_TRIALS = 96;
  localparam int REVIEW_CORE0_LEAD = 48;
  localparam int REVIEW_HOST_TRIALS = 72;
  localparam int REVIEW_HOST_BODY = 128;
  localparam int REVIEW_HOST_STORE_AT = 40;

  // issues of the host-race loop body on core 0, recorded by a background process
  int review_body_pc = -1;
  longint unsigned review_body_cycles[$];

  // operation kinds of the predicated-producer cases
  localparam int REVIEW_KIND_ALU = 0;
  localparam int REVIEW_KIND_MUL = 1;
  localparam int REVIEW_KIND_LOAD = 2;

  // the review cases reach the host port and the shared boot and compare steps through one
  // process. A simulator that inlines every task at its call then holds one copy of each.
  localparam int REVIEW_REG_READ = 0;
  localparam int REVIEW_REG_WRITE = 1;
  localparam int REVIEW_WINDOW_READ = 2;
  localparam int REVIEW_WINDOW_WRITE = 3;
  localparam int REVIEW_SET_WINDOW = 4;
  localparam int REVIEW_BOOT_STRAP = 5;
  localparam int REVIEW_BOOT_AND_RUN = 6;
  localparam int REVIEW_WAIT_BOOT = 7;
  localparam int REVIEW_WAIT_TASKS = 8;
  localparam int REVIEW_WAIT_END = 9;
  localparam int REVIEW_COMPARE = 10;
  localparam int REVIEW_INSTALL_AND_RESET = 11;

  int review_op = 0;
  bit [31:0] review_addr = '0;
  bit [31:0] review_data = '0;
  bit [1:0] review_resp = '0;
  bit review_ok = 0;
  bit review_requested = 0;
  bit review_served = 0;

  initial
    forever begin
      wait (review_requested);
      case (review_op)
        REVIEW_REG_READ: reg_read(review_addr, review_data);
        REVIEW_REG_WRITE: reg_write(review_addr, review_data);
        REVIEW_WINDOW_READ: window_read(review_addr, review_data, review_resp);
        REVIEW_WINDOW_WRITE: window_write(review_addr, review_data, 4'hF, review_resp);
        REVIEW_SET_WINDOW: set_window(review_addr);
        REVIEW_BOOT_STRAP: boot_cluster(BOOT_STRAP);
        REVIEW_BOOT_AND_RUN: boot_and_run(BOOT_STRAP, review_ok);
        REVIEW_WAIT_BOOT: wait_boot_done(review_ok);
        REVIEW_WAIT_TASKS: wait_tasks_ended(expected_tasks_ended(), review_ok);
        REVIEW_WAIT_END: wait_status(32'h6, 300000, "boot end", review_ok, review_data);
        REVIEW_COMPARE: compare_all();
        default: begin
          install_tasks(TABLE_ADDR);
          boot_auto <= 1'b0;
          boot_table_addr <= 32'h0;
          reset_cluster();
        end
      endcase
      review_requested = 0;
      review_served = 1;
    end

  task automatic review_request(int op, bit [31:0] addr = '0, bit [31:0] data = '0);
    wait (!review_requested);
    review_op = op;
    review_addr = addr;
    review_data = data;
    review_served = 0;
    review_requested = 1;
    wait (review_served);
  endtask

  task automatic review_step(int op, output bit ok);
    review_request(op);
    ok = review_ok;
  endtask

  task automatic review_reg_read(bit [31:0] offset, output bit [31:0] data);
    review_request(REVIEW_REG_READ, offset);
    data = review_data;
  endtask

  task automatic review_reg_write(bit [31:0] offset, bit [31:0] data);
    review_request(REVIEW_REG_WRITE, offset, data);
  endtask

  task automatic review_window_read(bit [31:0] addr, output bit [31:0] data, output bit [1:0] resp);
    review_request(REVIEW_WINDOW_READ, addr);
    data = review_data;
    resp = review_resp;
  endtask

  task automatic review_window_write(bit [31:0] addr, bit [31:0] data, output bit [1:0] resp);
    review_request(REVIEW_WINDOW_WRITE, addr, data);
    resp = review_resp;
  endtask

  // counted loop: set-up, the two bundles that run once, then the body starting at the returned index
  function automatic int review_loop(pg_program prog, int count, int body_length);
    void'(prog.add1(enc_loop(0, count, body_length + 2)));
    prog.nops(2);
    prog.seal();
    return prog.size();
  endfunction

  // stores the stage number, then polls the flag word until the host raises it to the stage.
  // The load, compare and branch are spaced at their latencies, so the loop never waits in
  // decode and INTERLOCK stays still while the core is parked. Returns the index of the store.
  function automatic int review_park(pg_program prog, int stage);
    int stage_store;
    int top;
    int branch;
    prog.seal();
    void'(prog.add1(enc_movi(REVIEW_STAGE, stage)));
    stage_store = prog.add1(enc_stw(REVIEW_STAGE, REVIEW_FLAG_BASE, REVIEW_REACHED - REVIEW_FLAG));
    top = prog.add1(enc_ldw(REVIEW_POLLED, REVIEW_FLAG_BASE, 0));
    prog.nops(2);
    void'(prog.add1(enc_cmpi(COND_LT, REVIEW_POLL_PRED, REVIEW_POLLED, stage)));
    prog.nops(2);
    branch = prog.new_bundle();
    prog.put(branch, 0, with_pred(enc_br(top - branch), REVIEW_POLL_PRED, 0));
    prog.nops(2);
    return stage_store;
  endfunction

  function automatic bit [31:0] review_window(int core, int offset);
    return `PG_ADDR_DTCM_BASE + (core << `PG_WINDOW_SHIFT) + offset;
  endfunction

  // the model passes every park at once; the hardware's polled values are not comparable
  function automatic void review_parks_in_model(int core);
    model.dtcm_write32(core, REVIEW_FLAG, REVIEW_RELEASED);
    skip_dtcm_word[core][REVIEW_FLAG] = 1'b1;
    skip_regs[core][REVIEW_POLLED] = 1'b1;
    skip_preds[core][REVIEW_POLL_PRED] = 1'b1;
  endfunction

  task automatic review_wait_parked(int core, int stage, output bit ok, input int max_cycles = 20000);
    longint unsigned start;
    bit [31:0] value;
    bit [1:0] resp;
    start = pg_tb_pkg::cycle;
    ok = 0;
    value = '0;
    while (pg_tb_pkg::cycle - start < max_cycles) begin
      review_window_read(review_window(core, REVIEW_REACHED), value, resp);
      if (resp == RESP_OKAY_CODE && value == 32'(stage)) begin
        ok = 1;
        break;
      end
      repeat (16) @(posedge clk);
    end
    check(ok, $sformatf("core %0d did not reach park %0d within %0d cycles (reached word 0x%08h)", core, stage,
                        max_cycles, value));
  endtask

  task automatic review_release(int core, int stage);
    bit [1:0] resp;
    review_window_write(review_window(core, REVIEW_FLAG), 32'(stage), resp);
    check(resp == RESP_OKAY_CODE, $sformatf("core %0d: release of park %0d answered %0d", core, stage, resp));
  endtask

  task automatic review_read_interlock(int core, output bit [31:0] value);
    review_reg_read(core_reg(core, `PG_CORE_INTERLOCK), value);
  endtask

  function automatic bit review_writes_register(slot_t op);
    case (f_class(op))
      CLASS_ALU: return f_op(op) != ALU_CMP && f_op(op) != ALU_CMPI;
      CLASS_SHIFT: return 1'b1;
      CLASS_MAC: return f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD;
      CLASS_CTRL: return f_op(op) == CTRL_CALL;
      default: return 1'b0;
    endcase
  endfunction

  // decode waits of a straight run of bundles, worked out from the latency table and the
  // multi-cycle operation rule of the instruction set. Every producer counts as writing,
  // because decode cannot know a predicate that is still in flight.
  function automatic int review_interlocks(pg_program prog, int first, int last);
    int reg_ready[64];
    int reg_done[64];
    int pred_ready[8];
    int pred_done[8];
    int acc_ready[4];
    int load_issue[8];
    int previous;
    int waits;
    for (int index = 0; index < 64; index++) begin
      reg_ready[index] = -1000;
      reg_done[index] = -1000;
    end
    for (int index = 0; index < 8; index++) begin
      pred_ready[index] = -1000;
      pred_done[index] = -1000;
      load_issue[index] = -1000;
    end
    for (int index = 0; index < 4; index++) acc_ready[index] = -1000;
    previous = -1;
    waits = 0;
    for (int index = first; index <= last; index++) begin
      int issue;
      issue = previous + 1;

      // operands
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        int reads[$];
        int writes[$];
        op = bundle_get(prog.bundles[index], unit);
        if (f_class(op) == CLASS_NOP) continue;
        if (f_class(op) == CLASS_CTRL) begin
          if (f_pred(op) != 0 && pred_done[f_pred(op)] > issue) issue = pred_done[f_pred(op)];
          if ((f_op(op) == CTRL_JR || f_op(op) == CTRL_LOOPR) && reg_done[f_ra(op)] > issue) issue = reg_done[f_ra(op)];
          continue;
        end
        op_resources(op, reads, writes);
        foreach (reads[entry]) begin
          if (reads[entry] < RES_PRED) begin
            if (reg_ready[reads[entry]] > issue) issue = reg_ready[reads[entry]];
          end else if (reads[entry] < RES_ACC) begin
            if (pred_ready[reads[entry]-RES_PRED] > issue) issue = pred_ready[reads[entry]-RES_PRED];
          end else if (reads[entry] < RES_MEMORY) begin
            if (acc_ready[reads[entry]-RES_ACC] > issue) issue = acc_ready[reads[entry]-RES_ACC];
          end
        end
        if (load_issue[unit] == previous && review_writes_register(op) && previous + 2 > issue) issue = previous + 2;
      end
      waits += issue - (previous + 1);

      // results
      for (int unit = 0; unit < prog.view.num_units; unit++) begin
        slot_t op;
        op = bundle_get(prog.bundles[index], unit);
        case (f_class(op))
          CLASS_ALU, CLASS_SHIFT:
            if (f_class(op) == CLASS_ALU && (f_op(op) == ALU_CMP || f_op(op) == ALU_CMPI)) begin
              pred_ready[f_pd(op)] = issue + 1;
              pred_done[f_pd(op)] = issue + 3;
            end else begin
              reg_ready[f_rd(op)] = issue + 1;
              reg_done[f_rd(op)] = issue + 4;
            end
          CLASS_MAC:
            if (f_op(op) == MAC_MUL || f_op(op) == MAC_ACCRD) begin
              reg_ready[f_rd(op)] = issue + 2;
              reg_done[f_rd(op)] = issue + 4;
            end else begin
              acc_ready[f_acc(op)] = issue + 1;
            end
          CLASS_MEM:
            if (f_op(op) <= MEM_LDBU) begin
              reg_ready[f_rd(op)] = issue + 3;
              reg_done[f_rd(op)] = issue + 5;
              load_issue[unit] = issue;
            end
          CLASS_CTRL:
            if (f_op(op) == CTRL_CALL) begin
              reg_ready[f_rd(op)] = issue + 1;
              reg_done[f_rd(op)] = issue + 4;
            end
          default: ;
        endcase
      end
      previous = issue;
    end
    return waits;
  endfunction

  // a data TCM word read by backdoor must carry valid check bits and the expected data
  task automatic review_check_word(int core, int offset, bit [31:0] expected, string what);
    logic [38:0] word;
    backdoor_read(core, offset, word);
    check(!$isunknown(word) && word[38:32] == hsiao_check(word[31:0]) && word[31:0] == expected,
          $sformatf("core %0d %s: word 0x%04h holds 0x%08h (check bits 0x%02h), expected 0x%08h", core, what, offset,
                    word[31:0], word[38:32], expected));
  endtask

  task automatic review_check_no_uncorrectable();
    bit [31:0] value;
    for (int core = 0; core < NUM_CORES; core++) begin
      review_reg_read(core_reg(core, `PG_CORE_ECC_STATUS), value);
      check(value[0] == 1'b0, $sformatf("core %0d ECC_STATUS 0x%0h: uncorrectable error reported", core, value));
    end
    review_reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[4] == 1'b0, $sformatf("IRQ_STATUS 0x%02h: uncorrectable-error event raised", value));
  endtask

  // R2-1: a merge and an external write on one word

  // sub-word stores meeting other stores and a load on one word; every word starts as REVIEW_OLD_WORD
  function automatic void review_subword_cases(pg_program prog);
    int low;
    int high;
    int index;
    low = prog.view.num_units - 2;
    high = prog.view.num_units - 1;
    prog.seal();

    // two byte stores of one bundle, in either slot order, and overlapping sizes
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(5, 11, 'h00));
    prog.put(index, high, enc_stb(9, 11, 'h01));
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(9, 11, 'h11));
    prog.put(index, high, enc_stb(5, 11, 'h10));
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(5, 11, 'h80));
    prog.put(index, high, enc_sth(10, 11, 'h80));

    // a sub-word store followed in the next bundle by a word store, from either port
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(5, 11, 'h22));
    index = prog.new_bundle();
    prog.put(index, low, enc_stw(12, 11, 'h20));
    index = prog.new_bundle();
    prog.put(index, high, enc_stb(5, 11, 'h33));
    index = prog.new_bundle();
    prog.put(index, low, enc_stw(12, 11, 'h30));
    index = prog.new_bundle();
    prog.put(index, low, enc_sth(10, 11, 'h42));
    index = prog.new_bundle();
    prog.put(index, high, enc_stw(12, 11, 'h40));

    // byte after byte, byte after word, and a load right behind a byte store
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(5, 11, 'h50));
    index = prog.new_bundle();
    prog.put(index, high, enc_stb(9, 11, 'h51));
    index = prog.new_bundle();
    prog.put(index, low, enc_stw(12, 11, 'h60));
    index = prog.new_bundle();
    prog.put(index, high, enc_stb(5, 11, 'h61));
    index = prog.new_bundle();
    prog.put(index, low, enc_stb(5, 11, 'h70));
    index = prog.new_bundle();
    prog.put(index, low, enc_ldw(20, 11, 'h70));

    // every word read back
    prog.nops(1);
    for (int word = 0; word <= 8; word++) void'(prog.pack(enc_ldw(21 + word % 8, 11, 16 * word)));
    prog.seal();
  endfunction

  // core 0 and core 1 share one prologue length, so both reach their race loops together.
  // Core 0 starts REVIEW_CORE0_LEAD bundles late and its body is one bundle shorter, so its
  // byte stores start well behind core 1's writes and gain about a cycle a trial. The faster
  // core must be the one that stores the byte: a merge that holds up the external write then
  // delays the slower core, which keeps the sweep moving instead of locking it at the collision.
  function automatic pg_program review_merge_program(int core, output int host_body);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int index;
    int low;
    prog = new(views[core]);
    low = NUM_UNITS - 2;
    host_body = -1;
    prog.init_state();
    regs = '{1, 2, 5, 6, 7, 8, 9, 10, 11, 12, 13};
    values = '{REVIEW_CORE_RACE, REVIEW_FLAG, 32'h0000_00AA,
               (core == 0) ? review_window(1, REVIEW_DUMMY) : review_window(0, REVIEW_CORE_RACE),
               32'h0D0D_0000 + core, REVIEW_HOST_RACE, 32'h0000_00BB, 32'h0000_CCDD, REVIEW_SUBWORD,
               32'h5566_7788, REVIEW_EXT_WORD};
    prog.load_constants(regs, values);
    prog.seal();

    // core 0 byte-stores into word i while core 1 writes it through core 0's window
    if (NUM_CORES >= 2 && core == 0) begin
      prog.nops(REVIEW_CORE0_LEAD);
      void'(review_loop(prog, REVIEW_CORE_TRIALS, 4));
      index = prog.new_bundle();
      prog.put(index, low, enc_stb(5, 1, 0));
      void'(prog.place(index, enc_addi(1, 1, 16)));
      prog.nops(2);
      index = prog.new_bundle();
      prog.put(index, low, enc_stw(7, 6, 0));
    end
    if (NUM_CORES >= 2 && core == 1) begin
      void'(review_loop(prog, REVIEW_CORE_TRIALS, 5));
      index = prog.new_bundle();
      prog.put(index, low, enc_stw(13, 6, 0));
      void'(prog.place(index, enc_addi(6, 6, 16)));
      prog.nops(4);
    end

    // the host writes word i at a delay of its own after the body of trial i starts
    if (core == 0) begin
      void'(review_park(prog, 1));
      host_body = review_loop(prog, REVIEW_HOST_TRIALS, REVIEW_HOST_BODY);
      prog.nops(REVIEW_HOST_STORE_AT);
      index = prog.new_bundle();
      prog.put(index, low, enc_stb(5, 8, 0));
      void'(prog.add1(enc_addi(8, 8, 16)));
      prog.nops(REVIEW_HOST_BODY - REVIEW_HOST_STORE_AT - 2);
    end

    review_subword_cases(prog);
    prog.finish();
    return prog;
  endfunction

  task automatic review_count_body_issues();
`ifndef PG_TB_PORTS_ONLY
    forever begin
      @(posedge clk);
      if (review_body_pc >= 0 && dut.g_core[0].u_core.issue_valid === 1'b1 &&
          int'(dut.g_core[0].u_core.issue_pc) == review_body_pc)
        review_body_cycles.push_back(pg_tb_pkg::cycle);
    end
`endif
  endtask

  // every trial word must end with the external word's upper bytes: 0x887766AA when the merge
  // wrote last and 0x88776655 when the external write did. Both must occur, or the sweep never
  // crossed the collision and the case was not tested.
  task automatic review_check_race(int base, int trials, string writer, int delays[$]);
    int merge_last;
    int external_last;
    int first_external;
    int last_merge;
    merge_last = 0;
    external_last = 0;
    first_external = -1;
    last_merge = -1;
    for (int trial = 0; trial < trials; trial++) begin
      logic [38:0] word;
      backdoor_read(0, base + 16 * trial, word);
      if ($isunknown(word) || word[38:32] != hsiao_check(word[31:0])) begin
        fail($sformatf("%s race, trial %0d: word 0x%04h holds 0x%010h with invalid check bits", writer, trial,
                       base + 16 * trial, word));
      end else if (word[31:0] == REVIEW_MERGED_WORD) begin
        merge_last++;
        last_merge = trial;
      end else if (word[31:0] == REVIEW_EXT_WORD) begin
        external_last++;
        if (first_external < 0) first_external = trial;
      end else if (word[31:0] == REVIEW_LOST_WORD) begin
        fail($sformatf("%s race, trial %0d: word 0x%04h holds 0x%08h, the merge wrote back over the %s write",
                       writer, trial, base + 16 * trial, word[31:0], writer));
      end else begin
        fail($sformatf("%s race, trial %0d: word 0x%04h holds 0x%08h, legal are 0x%08h and 0x%08h", writer, trial,
                       base + 16 * trial, word[31:0], REVIEW_MERGED_WORD, REVIEW_EXT_WORD));
      end
    end
    note($sformatf("%s race: %0d trials, merge last in %0d (last at trial %0d), %s write last in %0d (first at trial %0d)",
                   writer, trials, merge_last, last_merge, writer, external_last, first_external));
    if (delays.size() > 0 && first_external >= 0 && last_merge >= 0)
      note($sformatf("%s race: order flips between host delays %0d and %0d cycles", writer,
                     delays[first_external < last_merge ? first_external : last_merge],
                     delays[first_external < last_merge ? last_merge : first_external]));
    check(merge_last > 0 && external_last > 0,
          $sformatf("%s race: the sweep did not cross the collision (merge last %0d times, %s write last %0d times)",
                    writer, merge_last, writer, external_last));
  endtask

  task automatic test_r2_merge_ext();
    bit ok;
    bit [1:0] resp;
    int host_body;
    int saved_delay;
    int delays[$];
    int no_delays[$];
    int offsets[$];
    string cases[$];
    compare_counts = 0;
    one_task_per_core();
    host_body = -1;
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      int body;
      prog = review_merge_program(core, body);
      if (core == 0) host_body = body;
      images[core].take(prog);
      images[core].data.delete();
      for (int word = 0; word < 1024; word++) images[core].data.push_back(REVIEW_OLD_WORD);
      images[core].req[3] = 1'b1;
    end
    review_parks_in_model(0);
    for (int trial = 0; trial < REVIEW_CORE_TRIALS; trial++)
      if (NUM_CORES >= 2) skip_dtcm_word[0][REVIEW_CORE_RACE + 16 * trial] = 1'b1;
    for (int trial = 0; trial < REVIEW_HOST_TRIALS; trial++) skip_dtcm_word[0][REVIEW_HOST_RACE + 16 * trial] = 1'b1;

    review_request(REVIEW_BOOT_STRAP);
    run_model();
    review_body_pc = host_body;
    review_body_cycles.delete();
    fork
      review_count_body_issues();
    join_none
    review_step(REVIEW_WAIT_BOOT, ok);
    if (!ok) return;
    review_wait_parked(0, 1, ok);
    if (!ok) return;

    // host writes at delays of 0 to REVIEW_HOST_TRIALS-1 cycles after each body start
    review_request(REVIEW_SET_WINDOW, review_window(0, REVIEW_HOST_RACE));
    saved_delay = u_host.max_delay;
    u_host.max_delay = 0;
    review_release(0, 1);
    for (int trial = 0; trial < REVIEW_HOST_TRIALS; trial++) begin
      longint unsigned start;
      start = pg_tb_pkg::cycle;
      while (review_body_cycles.size() < trial + 1 && pg_tb_pkg::cycle - start < 4 * REVIEW_HOST_BODY) @(posedge clk);
      if (review_body_cycles.size() != trial + 1) begin
        fail($sformatf("host race, trial %0d: body issued %0d times, expected %0d", trial, review_body_cycles.size(),
                       trial + 1));
        break;
      end
      while (pg_tb_pkg::cycle < review_body_cycles[trial] + longint'(trial)) @(posedge clk);
      delays.push_back(int'(pg_tb_pkg::cycle - review_body_cycles[trial]));
      review_window_write(review_window(0, REVIEW_HOST_RACE + 16 * trial), REVIEW_EXT_WORD, resp);
      check(resp == RESP_OKAY_CODE, $sformatf("host race, trial %0d: window write answered %0d", trial, resp));
    end
    u_host.max_delay = saved_delay;
    review_step(REVIEW_WAIT_TASKS, ok);
    if (!ok) return;

    if (NUM_CORES >= 2) review_check_race(REVIEW_CORE_RACE, REVIEW_CORE_TRIALS, "core 1", no_delays);
    review_check_race(REVIEW_HOST_RACE, REVIEW_HOST_TRIALS, "host", delays);

    // stores of one core to one word, against the model
    offsets = '{'h00, 'h10, 'h80, 'h20, 'h30, 'h40, 'h50, 'h60, 'h70};
    cases = '{"two byte stores in one bundle", "two byte stores in one bundle, high slot first",
              "byte and halfword stores in one bundle", "byte store then word store, same port",
              "byte store then word store, other port", "halfword store then word store",
              "byte store then byte store", "word store then byte store", "byte store then load"};
    for (int core = 0; core < NUM_CORES; core++)
      foreach (offsets[entry])
        review_check_word(core, REVIEW_SUBWORD + offsets[entry], model.dtcm_read32(core, REVIEW_SUBWORD + offsets[entry]),
                          cases[entry]);
    review_check_no_uncorrectable();
    review_request(REVIEW_COMPARE);
  endtask

  // R2-2: a predicated producer between an older producer and its readers

  function automatic bit [31:0] review_producer(int kind, bit older, int rd, int number, pg_core_view view,
                                                output int unit, output slot_t op);
    case (kind)
      REVIEW_KIND_ALU: begin
        op = enc_movi(rd, older ? 1 : 2);
        unit = older ? ((view.num_units > 2) ? 2 : 0) : 1;
        return older ? 32'd1 : 32'd2;
      end
      REVIEW_KIND_MUL: begin
        op = older ? enc_mul(rd, 5, 6, 0) : enc_mul(rd, 5, 7, 0);
        unit = view.nth_unit_with(CLASS_MAC, older ? 0 : 1 % view.units_with(CLASS_MAC));
        return older ? 32'd15 : 32'd21;
      end
      default: begin
        op = enc_ldw(rd, 9, older ? 4 * number : 4 * number + 256);
        unit = older ? view.num_units - 2 : view.num_units - 1;
        return 32'h0;
      end
    endcase
  endfunction

  // older producer of rd, a producer of rd predicated on pd, and readers of rd on every unit
  // at the older producer's latency where the layout allows. With late set the compare that
  // decides pd sits in the bundle right before the predicated producer, after an earlier
  // compare that set the opposite value. Returns the value the readers must see.
  function automatic bit [31:0] review_pred_case(pg_program prog, pg_task_image image, int number, int older_kind,
                                                 int predicated_kind, int pd, bit pd_value, bit sense, bit late,
                                                 bit right_after);
    pg_core_view view;
    slot_t older_op;
    slot_t predicated_op;
    int older_unit;
    int predicated_unit;
    int latency[3];
    bit [31:0] older_value;
    bit [31:0] predicated_value;
    int rd;
    int first;
    int predicated_at;
    int readers_at;
    int index;
    view = prog.view;
    latency = '{1, 2, 3};
    rd = 10 + number % 8;
    older_value = review_producer(older_kind, 1, rd, number, view, older_unit, older_op);
    predicated_value = review_producer(predicated_kind, 0, rd, number, view, predicated_unit, predicated_op);
    if (older_kind == REVIEW_KIND_LOAD) older_value = image.data[number];
    if (predicated_kind == REVIEW_KIND_LOAD) predicated_value = image.data[number + 64];
    predicated_op = with_pred(predicated_op, pd, sense);

    // compare that sets pd, far enough ahead; the opposite value when a late compare follows
    prog.seal();
    index = prog.new_bundle();
    void'(prog.place(index, (pd_value ^ late) ? enc_cmpi(COND_EQ, pd, 0, 0) : enc_cmpi(COND_NE, pd, 0, 0)));
    prog.nops(2);

    first = prog.size();
    readers_at = first + ((latency[older_kind] > 1 + latency[predicated_kind]) ? latency[older_kind] :
                          1 + latency[predicated_kind]);
    predicated_at = right_after ? first + 1 : readers_at - latency[predicated_kind];
    while (prog.size() <= readers_at) void'(prog.new_bundle());
    prog.put(first, older_unit, older_op);
    prog.put(predicated_at, predicated_unit, predicated_op);
    if (late)
      if (prog.place(predicated_at - 1, pd_value ? enc_cmpi(COND_EQ, pd, 0, 0) : enc_cmpi(COND_NE, pd, 0, 0)) < 0)
        $fatal(1, "predicated case %0d: no slot for the late compare", number);

    // readers on every unit, the low load-store unit storing the value
    for (int unit = 0; unit < view.num_units; unit++) begin
      if (unit == view.num_units - 2) prog.put(readers_at, unit, enc_stw(rd, 1, 4 * number));
      else if (unit == view.num_units - 1) prog.put(readers_at, unit, enc_add(20 + unit, rd, 0));
      else prog.put(readers_at, unit, enc_addi(20 + unit, rd, unit + 1));
    end
    prog.nops(2);
    return (pd_value ^ sense) ? predicated_value : older_value;
  endfunction

  // two predicated producers in flight between the older one and the readers
  function automatic bit [31:0] review_pred_pair(pg_program prog, int number, int first_pd, bit first_value,
                                                 int second_pd);
    int rd;
    int index;
    rd = 10 + number % 8;
    prog.seal();
    index = prog.new_bundle();
    void'(prog.place(index, first_value ? enc_cmpi(COND_EQ, first_pd, 0, 0) : enc_cmpi(COND_NE, first_pd, 0, 0)));
    void'(prog.place(index, enc_cmpi(COND_NE, second_pd, 0, 0)));
    prog.nops(2);
    index = prog.new_bundle();
    prog.put(index, (prog.view.num_units > 2) ? 2 : 0, enc_movi(rd, 1));
    index = prog.new_bundle();
    prog.put(index, 1, with_pred(enc_movi(rd, 2), first_pd, 0));
    index = prog.new_bundle();
    prog.put(index, 0, with_pred(enc_movi(rd, 3), second_pd, 0));
    index = prog.new_bundle();
    for (int unit = 0; unit < prog.view.num_units; unit++) begin
      if (unit == prog.view.num_units - 2) prog.put(index, unit, enc_stw(rd, 1, 4 * number));
      else prog.put(index, unit, enc_addi(20 + unit, rd, unit + 1));
    end
    prog.nops(2);
    return first_value ? 32'd2 : 32'd1;
  endfunction

  task automatic test_r2_pred_forward();
    bit ok;
    bit [31:0] expected[NUM_CORES][$];
    string names[$];
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      pg_task_image image;
      int regs[$];
      bit [31:0] values[$];
      image = images[core];
      fill_data(image, 128, 32'h5200 + core);
      prog = new(views[core]);
      prog.init_state();
      regs = '{1, 5, 6, 7, 9};
      values = '{STORE_AREA, 32'd3, 32'd5, 32'd7, DATA_DST};
      prog.load_constants(regs, values);
      names.delete();

      // older, predicated, pd, pd value, sense, late compare, predicated right after the older
      expected[core].push_back(review_pred_case(prog, image, 0, REVIEW_KIND_ALU, REVIEW_KIND_ALU, 1, 0, 0, 0, 1));
      names.push_back("alu, (p1 false) alu");
      expected[core].push_back(review_pred_case(prog, image, 1, REVIEW_KIND_ALU, REVIEW_KIND_ALU, 2, 1, 0, 0, 1));
      names.push_back("alu, (p2 true) alu");
      expected[core].push_back(review_pred_case(prog, image, 2, REVIEW_KIND_ALU, REVIEW_KIND_ALU, 1, 0, 1, 0, 1));
      names.push_back("alu, (!p1 true) alu");
      expected[core].push_back(review_pred_case(prog, image, 3, REVIEW_KIND_ALU, REVIEW_KIND_ALU, 1, 0, 0, 1, 1));
      names.push_back("alu, (p1 false, in flight) alu");
      expected[core].push_back(review_pred_case(prog, image, 4, REVIEW_KIND_MUL, REVIEW_KIND_ALU, 1, 0, 0, 0, 1));
      names.push_back("mul, (p1 false) alu");
      expected[core].push_back(review_pred_case(prog, image, 5, REVIEW_KIND_MUL, REVIEW_KIND_ALU, 1, 0, 0, 1, 1));
      names.push_back("mul, (p1 false, in flight) alu");
      expected[core].push_back(review_pred_case(prog, image, 6, REVIEW_KIND_MUL, REVIEW_KIND_ALU, 2, 1, 0, 1, 1));
      names.push_back("mul, (p2 true, in flight) alu");
      expected[core].push_back(review_pred_case(prog, image, 7, REVIEW_KIND_LOAD, REVIEW_KIND_ALU, 1, 0, 0, 0, 0));
      names.push_back("load, (p1 false) alu before the readers");
      expected[core].push_back(review_pred_case(prog, image, 8, REVIEW_KIND_LOAD, REVIEW_KIND_ALU, 1, 0, 0, 1, 0));
      names.push_back("load, (p1 false, in flight) alu before the readers");
      expected[core].push_back(review_pred_case(prog, image, 9, REVIEW_KIND_LOAD, REVIEW_KIND_ALU, 1, 0, 0, 0, 1));
      names.push_back("load, (p1 false) alu");
      expected[core].push_back(review_pred_case(prog, image, 10, REVIEW_KIND_LOAD, REVIEW_KIND_ALU, 2, 1, 0, 1, 1));
      names.push_back("load, (p2 true, in flight) alu");
      expected[core].push_back(review_pred_case(prog, image, 11, REVIEW_KIND_ALU, REVIEW_KIND_MUL, 1, 0, 0, 0, 1));
      names.push_back("alu, (p1 false) mul");
      expected[core].push_back(review_pred_case(prog, image, 12, REVIEW_KIND_ALU, REVIEW_KIND_MUL, 1, 0, 0, 1, 1));
      names.push_back("alu, (p1 false, in flight) mul");
      expected[core].push_back(review_pred_case(prog, image, 13, REVIEW_KIND_ALU, REVIEW_KIND_MUL, 2, 1, 0, 0, 1));
      names.push_back("alu, (p2 true) mul");
      expected[core].push_back(review_pred_case(prog, image, 14, REVIEW_KIND_ALU, REVIEW_KIND_LOAD, 1, 0, 0, 0, 1));
      names.push_back("alu, (p1 false) load");
      expected[core].push_back(review_pred_case(prog, image, 15, REVIEW_KIND_ALU, REVIEW_KIND_LOAD, 1, 0, 0, 1, 1));
      names.push_back("alu, (p1 false, in flight) load");
      expected[core].push_back(review_pred_case(prog, image, 16, REVIEW_KIND_ALU, REVIEW_KIND_LOAD, 2, 1, 0, 0, 1));
      names.push_back("alu, (p2 true) load");
      expected[core].push_back(review_pred_case(prog, image, 17, REVIEW_KIND_LOAD, REVIEW_KIND_MUL, 1, 0, 0, 0, 1));
      names.push_back("load, (p1 false) mul");
      expected[core].push_back(review_pred_case(prog, image, 18, REVIEW_KIND_MUL, REVIEW_KIND_LOAD, 1, 0, 0, 1, 1));
      names.push_back("mul, (p1 false, in flight) load");
      expected[core].push_back(review_pred_pair(prog, 19, 1, 0, 3));
      names.push_back("alu, (p1 false) alu, (p3 false) alu");
      expected[core].push_back(review_pred_pair(prog, 20, 2, 1, 3));
      names.push_back("alu, (p2 true) alu, (p3 false) alu");
      prog.finish();
      image.take(prog);
      image.req[3] = 1'b1;
    end
    review_step(REVIEW_BOOT_AND_RUN, ok);
    for (int core = 0; core < NUM_CORES; core++)
      for (int number = 0; number < expected[core].size(); number++) begin
        bit [31:0] modelled;
        modelled = model.dtcm_read32(core, STORE_AREA + 4 * number);
        if (modelled != expected[core][number])
          fail($sformatf("test program: core %0d case %0d (%s) gives 0x%08h in the model, the rule gives 0x%08h", core,
                         number, names[number], modelled, expected[core][number]));
        if (ok) review_check_word(core, STORE_AREA + 4 * number, modelled, $sformatf("predicated case %0d (%s)",
                                                                                    number, names[number]));
      end
    if (ok) review_request(REVIEW_COMPARE);
  endtask

  // R2-5: sub-word stores into words that start from random RAM contents

  function automatic pg_program review_uninit_program(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    int low;
    int high;
    int index;
    prog = new(views[core]);
    low = NUM_UNITS - 2;
    high = NUM_UNITS - 1;
    prog.init_state();
    regs = '{1, 5, 6, 7};
    values = '{32'h0000_4000, 32'h0000_00A5, 32'h0000_B6C7, 32'h0000_4400};
    prog.load_constants(regs, values);
    prog.seal();

    // a byte and a halfword at every offset, in every bank, from both ports
    for (int bank = 0; bank < 4; bank++)
      for (int offset = 0; offset < 4; offset++) begin
        index = prog.new_bundle();
        prog.put(index, (offset % 2 == 0) ? low : high, enc_stb(5, 1, 64 * offset + 4 * bank + offset));
        prog.put(index, (offset % 2 == 0) ? high : low, enc_sth(6, 7, 64 * offset + 4 * bank + (offset & 2)));
      end

    // the words back, their untouched bytes, and a word no store reached
    prog.nops(2);
    for (int bank = 0; bank < 4; bank++)
      for (int offset = 0; offset < 4; offset++) begin
        void'(prog.pack(enc_ldw(10 + (4 * bank + offset) % 16, 1, 64 * offset + 4 * bank)));
        void'(prog.pack(enc_ldw(26 + (bank + offset) % 4, 7, 64 * offset + 4 * bank)));
        void'(prog.pack(enc_ldbu(30, 1, 64 * offset + 4 * bank + (offset + 2) % 4)));
      end
    void'(prog.pack(enc_ldw(31, 1, 'h1F0)));
    void'(prog.pack(enc_ldw(31, 1, 'h10)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_r2_uninit_store();
    bit ok;
    bit [31:0] value;
    bit [1:0] resp;
    bit [38:0] last_word;
    logic [38:0] readback;
    pg_rng rng;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(review_uninit_program(core));
      fill_data(images[core], 64, 32'h5500 + core);
      images[core].req[3] = 1'b1;
    end

    // random check and data bits in every RAM word, before the reset is released
    rng = new(test_seed * 32'd31 + 32'd5);
    @(posedge clk);
    for (int core = 0; core < NUM_CORES; core++)
      for (int bank = 0; bank < `PG_DTCM_BANKS; bank++)
        for (int index = 0; index < `PG_DTCM_BANK_DEPTH; index++) begin
          bit [31:0] check_bits;
          check_bits = rng.next();
          last_word = {check_bits[6:0], 32'(rng.next())};
          backdoor_write(core, 16 * index + 4 * bank, last_word);
        end
    backdoor_read(NUM_CORES - 1, 'hFFFC, readback);
    check(readback === last_word, $sformatf("random fill: last word reads back 0x%010h, written 0x%010h", readback,
                                            last_word));

    // right after release, a read and a write through the window wait for the initialisation
    review_request(REVIEW_BOOT_STRAP);
    review_window_read(review_window(0, 'h4010), value, resp);
    check(resp == RESP_OKAY_CODE && value == 32'h0,
          $sformatf("window read of 0x4010 right after reset: 0x%08h, response %0d, expected zero and OKAY", value, resp));
    review_window_write(review_window(0, 'h4010), 32'h1357_9BDF, resp);
    check(resp == RESP_OKAY_CODE, $sformatf("window write of 0x4010 right after reset answered %0d", resp));
    model.dtcm_write32(0, 'h4010, 32'h1357_9BDF);
    run_model();
    review_step(REVIEW_WAIT_BOOT, ok);
    if (!ok) return;
    review_step(REVIEW_WAIT_TASKS, ok);
    if (!ok) return;
    review_check_no_uncorrectable();
    for (int core = 0; core < NUM_CORES; core++) begin
      review_reg_read(core_reg(core, `PG_CORE_ECC_COUNT), value);
      check(value == 0, $sformatf("core %0d ECC_COUNT %0d after initialisation, expected 0", core, value));
    end
    review_request(REVIEW_COMPARE);
  endtask

  // R2-4: the default operator mix and a bundle of four accumulates and two loads

  // the default mix: ALU everywhere, SHIFT on 0 and on 2 and 3 unless load-store (the last unit
  // too below five units), MAC on every unit
  function automatic bit [31:0] review_default_mix_word(int units);
    bit [31:0] word;
    word = '0;
    for (int unit = 0; unit < units; unit++) begin
      word[3*unit+OPS_ALU] = 1'b1;
      word[3*unit+OPS_SHIFT] = (unit == 0 || ((unit == 2 || unit == 3) && unit < units - 2) ||
                                (unit == units - 1 && units < 5));
      word[3*unit+OPS_MAC] = 1'b1;
    end
    return word;
  endfunction

  function automatic pg_program review_mix_program(int core);
    pg_program prog;
    pg_core_view view;
    int regs[$];
    bit [31:0] values[$];
    int mac_units[$];
    int load_units[$];
    int index;
    view = views[core];
    prog = new(view);
    prog.init_state();
    regs = '{1, 8, 9, 10, 11, 12, 13, 14, 15};
    values = '{DATA_DST, 32'h7FFF_8001, 32'hFFFF_0003, 32'h1234_8765, 32'h0000_7FFF, 32'h8000_0000, 32'hFFFF_FFFF,
               32'(32'h0101_0101 * (core + 1)), 32'h7FFF_7FFF};
    prog.load_constants(regs, values);
    prog.seal();

    // up to four MAC units that are not load-store units, the load-store units for loads
    for (int unit = 0; unit < NUM_UNITS - 2 && mac_units.size() < 4; unit++)
      if (view.capable(unit, CLASS_MAC)) mac_units.push_back(unit);
    for (int unit = NUM_UNITS - 2; unit < NUM_UNITS && mac_units.size() < 4; unit++)
      if (view.capable(unit, CLASS_MAC) && mac_units.size() == 0) mac_units.push_back(unit);
    for (int unit = NUM_UNITS - 2; unit < NUM_UNITS; unit++) begin
      bit taken;
      taken = 0;
      foreach (mac_units[entry]) if (mac_units[entry] == unit) taken = 1;
      if (!taken) load_units.push_back(unit);
    end

    foreach (mac_units[entry]) void'(prog.add1(enc_macz(entry, 8 + entry, 9 + entry, 0)));

    // eight bundles of accumulates and loads; from the fourth on the accumulates use loaded words
    for (int step = 0; step < 8; step++) begin
      index = prog.new_bundle();
      foreach (mac_units[entry]) begin
        int first;
        first = (step >= 3 && entry < load_units.size()) ? 16 + (2 * (step - 3) + entry) % 8 : 8 + (step + entry) % 8;
        prog.put(index, mac_units[entry], (entry == 2) ? enc_msu(entry, first, 8 + (step * 3 + entry) % 8, step) :
                                                         enc_mac(entry, first, 8 + (step * 3 + entry) % 8, step));
      end
      foreach (load_units[entry]) prog.put(index, load_units[entry], enc_ldw(16 + (2 * step + entry) % 8, 1, 8 * step + 4 * entry));
    end

    // read-out of every accumulator, stored for the memory comparison
    foreach (mac_units[entry]) begin
      index = prog.new_bundle();
      prog.put(index, mac_units[(entry + 1) % mac_units.size()], enc_accrd(24 + entry, entry, 4 * entry, entry[0], entry[1]));
    end
    prog.nops(1);
    foreach (mac_units[entry]) void'(prog.pack(enc_stw(24 + entry, 1, 'h100 + 4 * entry)));
    prog.finish();
    return prog;
  endfunction

  task automatic test_r2_default_mix();
    bit ok;
    bit [31:0] value;
    bit [31:0] table_word;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(review_mix_program(core));
      fill_data(images[core], 64, 32'h5400 + core);
      images[core].req[3] = 1'b1;
    end
    review_step(REVIEW_BOOT_AND_RUN, ok);

    // operator mix of every core as the host sees it
    for (int core = 0; core < NUM_CORES; core++) begin
      bit [31:0] expected;
      review_reg_read(`PG_REG_UNIT_OPS + 4 * core, value);
      if (UNIT_OPS == '0) begin
        expected = review_default_mix_word(NUM_UNITS);
        case (NUM_UNITS)
          2: table_word = 32'o77;
          4: table_word = 32'o7557;
          6: table_word = 32'o557757;
          8: table_word = 32'o55557757;
          default: table_word = expected;
        endcase
        if (table_word != expected)
          fail($sformatf("test: default mix rule gives 'o%0o, the table 'o%0o", expected, table_word));
        for (int unit = 0; unit < NUM_UNITS; unit++) begin
          check(value[3*unit+OPS_ALU] == 1'b1, $sformatf("core %0d UNIT_OPS 'o%0o: no ALU on unit %0d", core, value, unit));
          check(value[3*unit+OPS_MAC] == 1'b1,
                $sformatf("core %0d UNIT_OPS 'o%0o: MAC bit of unit %0d is %0d", core, value, unit, value[3*unit+OPS_MAC]));
          check(value[3*unit+OPS_SHIFT] == table_word[3*unit+OPS_SHIFT],
                $sformatf("core %0d UNIT_OPS 'o%0o: SHIFT bit of unit %0d is %0d", core, value, unit,
                          value[3*unit+OPS_SHIFT]));
        end
      end else begin
        expected = 32'(UNIT_OPS_WIDE[3*NUM_UNITS*core+:24] & ((32'd1 << (3 * NUM_UNITS)) - 1));
      end
      check(value == expected, $sformatf("core %0d UNIT_OPS 'o%0o, expected 'o%0o", core, value, expected));
    end
    if (ok) review_request(REVIEW_COMPARE);
  endtask

  // DR-18: a chain of accumulates into one accumulator on consecutive bundles

  function automatic pg_program review_chain_program(int core, output int first, output int last,
                                                     output int chain_first, output int chain_last);
    pg_program prog;
    pg_core_view view;
    int regs[$];
    bit [31:0] values[$];
    int macs;
    int index;
    view = views[core];
    macs = view.units_with(CLASS_MAC);
    prog = new(view);
    prog.init_state();
    regs = '{1, 2, 5, 6, 7, 8, 9, 10, 11, 12};
    values = '{STORE_AREA, REVIEW_FLAG, 32'h7FFF_8001, 32'hFFFF_0003, 32'h1234_8765, 32'h0000_7FFF,
               32'h8000_0000, 32'hFFFF_FFFF, 32'(32'h0101_0203 * (core + 1)), 32'h7FFF_7FFF};
    prog.load_constants(regs, values);
    void'(review_park(prog, 1));
    first = prog.size();

    // twenty accumulates into a1, each on the next MAC unit, with independent work beside them
    chain_first = prog.size();
    for (int step = 0; step < 20; step++) begin
      slot_t op;
      int a;
      int b;
      a = 5 + step % 8;
      b = 5 + (3 * step + 1) % 8;
      if (step == 0) op = enc_macz(1, a, b, 0);
      else if (step % 5 == 3) op = enc_msu(1, a, b, step);
      else op = enc_mac(1, a, b, step);
      index = prog.new_bundle();
      prog.put(index, view.nth_unit_with(CLASS_MAC, step % macs), op);
      void'(prog.place(index, enc_addi(20 + step % 8, 5 + (step + 2) % 8, step)));
    end
    chain_last = prog.size() - 1;

    // read-outs right behind the chain; r16 reads an ACCRD result one bundle later and waits once
    index = prog.new_bundle();
    prog.put(index, view.nth_unit_with(CLASS_MAC, 20 % macs), enc_accrd(13, 1, 0, 0, 0));
    index = prog.new_bundle();
    prog.put(index, view.nth_unit_with(CLASS_MAC, 21 % macs), enc_accrd(14, 1, 8, 1, 1));
    void'(prog.add2(enc_add(15, 13, 5), enc_add(16, 14, 5)));
    void'(prog.add2(enc_stw(15, 1, 0), enc_stw(16, 1, 4)));
    last = prog.size();
    prog.finish();
    return prog;
  endfunction

  task automatic test_dr18_mac_chain();
    bit ok;
    bit [31:0] at_park[NUM_CORES];
    bit [31:0] again;
    bit [31:0] after;
    int expected[NUM_CORES];
    compare_counts = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      int first;
      int last;
      int chain_first;
      int chain_last;
      prog = review_chain_program(core, first, last, chain_first, chain_last);
      expected[core] = review_interlocks(prog, first, last);
      if (review_interlocks(prog, chain_first, chain_last) != 0 || expected[core] != 1)
        fail($sformatf("test program: core %0d chain is not hand-scheduled (%0d waits in the chain, %0d in all)", core,
                       review_interlocks(prog, chain_first, chain_last), expected[core]));
      images[core].take(prog);
      review_parks_in_model(core);
    end
    review_request(REVIEW_BOOT_STRAP);
    run_model();
    review_step(REVIEW_WAIT_BOOT, ok);
    if (!ok) return;

    // INTERLOCK stands still while the cores are parked, then rises only by the planned wait
    for (int core = 0; core < NUM_CORES; core++) begin
      review_wait_parked(core, 1, ok);
      if (!ok) return;
    end
    for (int core = 0; core < NUM_CORES; core++) review_read_interlock(core, at_park[core]);
    repeat (64) @(posedge clk);
    for (int core = 0; core < NUM_CORES; core++) begin
      review_read_interlock(core, again);
      check(again == at_park[core], $sformatf("core %0d INTERLOCK moved from %0d to %0d while parked", core,
                                             at_park[core], again));
      at_park[core] = again;
    end
    for (int core = 0; core < NUM_CORES; core++) review_release(core, 1);
    review_step(REVIEW_WAIT_TASKS, ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) begin
      review_read_interlock(core, after);
      check(after - at_park[core] == 32'(expected[core]),
            $sformatf("core %0d: INTERLOCK rose by %0d across the accumulate chain and its read-out, expected %0d", core,
                      after - at_park[core], expected[core]));
    end
    review_request(REVIEW_COMPARE);
  endtask

  // DR-19: the defect record and data images that end at 0xFF00

  function automatic bit [31:0] review_marker(int core, int offset);
    return 32'hDE00_0000 | (32'(core) << 16) | 32'(offset);
  endfunction

  function automatic bit [31:0] review_record_word(int core, int offset);
    if (offset == `PG_DEFECT_BASE) return REVIEW_RECORD_MARKER + 32'(core);
    return review_marker(core, offset);
  endfunction

  function automatic pg_program review_record_program(int core);
    pg_program prog;
    int regs[$];
    bit [31:0] values[$];
    prog = new(views[core]);
    prog.init_state();
    regs = '{1, 5};
    values = '{32'h0000_FF00, STORE_AREA};
    prog.load_constants(regs, values);
    prog.seal();
    void'(prog.pack(enc_ldw(10, 1, 0)));
    void'(prog.pack(enc_ldw(11, 1, 4)));
    void'(prog.pack(enc_ldw(12, 1, 'hFC)));
    void'(prog.pack(enc_ldw(13, 1, -4)));
    void'(prog.pack(enc_ldw(14, 1, -256)));
    prog.nops(2);
    void'(prog.pack(enc_add(15, 13, 14)));
    void'(prog.pack(enc_stw(15, 5, 0)));
    void'(prog.pack(enc_stw(11, 5, 4)));
    prog.finish();
    return prog;
  endfunction

  // self-test is switched off, so within the record only the guard's MARKER write is expected.
  task automatic review_boot_with_markers();
    review_request(REVIEW_INSTALL_AND_RESET);
    review_reg_write(REVIEW_REG_REPAIR_CFG, 32'h0);
    for (int core = 0; core < NUM_CORES; core++)
      for (int offset = `PG_DEFECT_BASE; offset < `PG_DTCM_BYTES; offset += 4) begin
        bit [1:0] resp;
        review_window_write(review_window(core, offset), review_marker(core, offset), resp);
        check(resp == RESP_OKAY_CODE, $sformatf("core %0d: marker write to 0x%04h answered %0d", core, offset, resp));
        model.dtcm_write32(core, offset, review_record_word(core, offset));
      end
    review_reg_write(`PG_REG_BOOT_TABLE, TABLE_ADDR);
    review_reg_write(`PG_REG_CTRL, 32'h2);
    model.boot_from_table(TABLE_ADDR);
    run_model();
  endtask

  task automatic review_check_record(int core, string when);
    int wrong;
    wrong = 0;
    review_check_word(core, `PG_DEFECT_BASE, REVIEW_RECORD_MARKER + 32'(core), {when, ", MARKER written by the guard"});
    for (int offset = `PG_DEFECT_BASE + 4; offset < `PG_DTCM_BYTES; offset += 4) begin
      logic [38:0] word;
      backdoor_read(core, offset, word);
      if ($isunknown(word) || word[38:32] != hsiao_check(word[31:0]) || word[31:0] != review_marker(core, offset)) begin
        if (wrong < 4)
          fail($sformatf("core %0d %s: defect record word 0x%04h holds 0x%08h (check bits 0x%02h), marker 0x%08h", core,
                         when, offset, word[31:0], word[38:32], review_marker(core, offset)));
        wrong++;
      end
    end
    check(wrong == 0, $sformatf("core %0d %s: %0d defect record words lost their marker", core, when, wrong));
  endtask

  task automatic test_dr19_defect_record();
    bit ok;
    bit [31:0] status;
    bit [31:0] value;

    // every image ends exactly at 0xFF00; core 1 fills the upper half of its TCM
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(review_record_program(core));
      if (core == 1) begin
        fill_data(images[core], ('hFF00 - 'h8000) / 4, 32'h5900 + core);
        images[core].data_dst = 'h8000;
      end else begin
        fill_data(images[core], (core == 0) ? 64 : 4, 32'h5900 + core);
        images[core].data_dst = 'hFF00 - 4 * images[core].data.size();
      end
      images[core].req[3] = 1'b1;
    end
    review_boot_with_markers();
    review_step(REVIEW_WAIT_BOOT, ok);
    if (!ok) return;
    review_step(REVIEW_WAIT_TASKS, ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) review_check_record(core, "image ending at 0xFF00");
    review_request(REVIEW_COMPARE);

    // core 0's image crosses 0xFF00 by one beat: boot ends with an error and core 0 stays halted
    setup_environment();
    u_mem.clear_memory();
    for (int core = 0; core < NUM_CORES; core++) skip_dtcm_word[core].delete();
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      images[core].take(review_record_program(core));
      fill_data(images[core], (core == 0) ? 68 : 16, 32'h5A00 + core);
      images[core].data_dst = (core == 0) ? 'hFE00 : DATA_DST;
      images[core].req[3] = 1'b1;
    end
    for (int offset = 'hFE00; offset < 'hFF00; offset += 4) skip_dtcm_word[0][offset] = 1'b1;
    review_boot_with_markers();
    review_step(REVIEW_WAIT_END, ok);
    if (!ok) return;
    repeat (64) @(posedge clk);
    review_reg_read(`PG_REG_STATUS, status);
    check(status[1] && status[2], $sformatf("boot with an image crossing 0xFF00 ended with STATUS 0x%08h, expected DONE and ERROR",
                                            status));
    review_reg_read(`PG_REG_IRQ_STATUS, value);
    check(value[1:0] == 2'b11, $sformatf("IRQ_STATUS 0x%02h, expected boot done and boot error", value));
    review_reg_read(REVIEW_REG_TASK_STATE, value);
    check(value[4] == 1'b1, $sformatf("TASK_STATE_0 0x%02h: task with the crossing image not marked unassigned", value));
    review_step(REVIEW_WAIT_TASKS, ok);
    if (!ok) return;
    review_reg_read(core_reg(0, `PG_CORE_STATE), value);
    check(value[5] == 1'b1 && value[4] == 1'b0, $sformatf("core 0 STATE 0x%02h, expected halted and not running", value));
    for (int core = 0; core < NUM_CORES; core++) review_check_record(core, "image crossing 0xFF00");
    for (int offset = 'hFE00; offset < 'hFF00; offset += 64) begin
      logic [38:0] word;
      backdoor_read(0, offset, word);
      note($sformatf("core 0 word 0x%04h after the refused image: 0x%08h (not specified, not checked)", offset,
                     word[31:0]));
    end
    review_request(REVIEW_COMPARE);
  endtask

  // DR-1: the write port of a load-store unit in the issue cycle after a load

  // each case runs between two parks; the expected waits are those of the instruction set.
  function automatic int review_port_case(pg_program prog, int number);
    pg_core_view view;
    int low;
    int high;
    int index;
    view = prog.view;
    low = view.num_units - 2;
    high = view.num_units - 1;
    prog.seal();
    case (number)
      0, 1: begin
        index = prog.new_bundle();
        prog.put(index, number == 0 ? low : high, enc_ldw(10, 1, 4 * number));
        index = prog.new_bundle();
        prog.put(index, number == 0 ? low : high, enc_addi(11, 5, 7 + number));
        prog.nops(1);
        void'(prog.add1(enc_add(12, 10, 11)));
        void'(prog.add1(enc_stw(12, 6, 4 * number)));
        return 1;
      end
      2: begin
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(13, 1, 8));
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(14, 1, 12));
        prog.nops(2);
        void'(prog.add1(enc_add(15, 13, 14)));
        void'(prog.add1(enc_stw(15, 6, 8)));
        return 0;
      end
      3: begin
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(16, 1, 16));
        index = prog.new_bundle();
        prog.put(index, low, enc_stw(5, 6, 12));
        prog.nops(2);
        void'(prog.add1(enc_stw(16, 6, 16)));
        return 0;
      end
      4: begin
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(17, 1, 20));
        index = prog.new_bundle();
        prog.put(index, low, enc_cmpi(COND_EQ, 5, 5, 'h55));
        prog.nops(1);
        void'(prog.add1(with_pred(enc_addi(18, 17, 1), 5, 0)));
        void'(prog.add1(enc_stw(18, 6, 20)));
        return 0;
      end
      5: begin
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(19, 1, 24));
        index = prog.new_bundle();
        prog.put(index, high, enc_addi(10, 5, 9));
        prog.nops(2);
        void'(prog.add2(enc_stw(19, 6, 24), enc_stw(10, 6, 28)));
        return 0;
      end
      6: begin
        index = prog.new_bundle();
        prog.put(index, low, enc_ldw(11, 1, 28));
        prog.nops(1);
        index = prog.new_bundle();
        prog.put(index, low, enc_addi(12, 5, 3));
        prog.nops(1);
        void'(prog.add2(enc_stw(11, 6, 32), enc_stw(12, 6, 36)));
        return 0;
      end
      default: begin
        index = prog.new_bundle();
        prog.put(index, high, enc_ldw(13, 1, 32));
        index = prog.new_bundle();
        prog.put(index, high, view.capable(high, CLASS_SHIFT) ? enc_shli(14, 5, 3) : enc_addi(14, 5, 3));
        prog.nops(1);
        void'(prog.add1(enc_add(15, 13, 14)));
        void'(prog.add1(enc_stw(15, 6, 40)));
        return 1;
      end
    endcase
  endfunction

  localparam int REVIEW_PORT_CASES = 8;

  task automatic test_dr1_write_port();
    bit ok;
    int expected[NUM_CORES][REVIEW_PORT_CASES];
    int spec_waits[REVIEW_PORT_CASES];
    bit [31:0] at_park[NUM_CORES];
    bit [31:0] after;
    string names[REVIEW_PORT_CASES];
    names = '{"load then ALU write on the low load-store unit", "load then ALU write on the high load-store unit",
              "load then load on one unit", "load then store on one unit", "load then compare on one unit",
              "load then ALU write on the other load-store unit", "load, empty bundle, then ALU write on one unit",
              "load then shift write on the high load-store unit"};
    compare_counts = 0;
    one_task_per_core();
    for (int core = 0; core < NUM_CORES; core++) begin
      pg_program prog;
      int regs[$];
      bit [31:0] values[$];
      int start;
      prog = new(views[core]);
      prog.init_state();
      regs = '{1, 2, 5, 6};
      values = '{DATA_DST, REVIEW_FLAG, 32'h0000_0055, STORE_AREA};
      prog.load_constants(regs, values);
      void'(review_park(prog, 1));
      start = prog.size();
      for (int number = 0; number < REVIEW_PORT_CASES; number++) begin
        int stop;
        spec_waits[number] = review_port_case(prog, number);
        if (number < REVIEW_PORT_CASES - 1) begin
          stop = review_park(prog, number + 2);
          expected[core][number] = review_interlocks(prog, start, stop);
          start = prog.size();
        end else begin
          stop = prog.size();
          prog.finish();
          expected[core][number] = review_interlocks(prog, start, stop);
        end
        if (expected[core][number] != spec_waits[number])
          fail($sformatf("test program: core %0d case %0d (%s) works out to %0d waits, the instruction set says %0d",
                         core, number, names[number], expected[core][number], spec_waits[number]));
      end
      images[core].take(prog);
      fill_data(images[core], 64, 32'h5100 + core);
      images[core].req[3] = 1'b1;
      review_parks_in_model(core);
    end
    review_request(REVIEW_BOOT_STRAP);
    run_model();
    review_step(REVIEW_WAIT_BOOT, ok);
    if (!ok) return;
    for (int core = 0; core < NUM_CORES; core++) begin
      review_wait_parked(core, 1, ok);
      if (!ok) return;
      review_read_interlock(core, at_park[core]);
    end

    // one case per park: release, wait for the next park, read INTERLOCK
    for (int number = 0; number < REVIEW_PORT_CASES; number++) begin
      for (int core = 0; core < NUM_CORES; core++) review_release(core, number + 1);
      if (number < REVIEW_PORT_CASES - 1) begin
        for (int core = 0; core < NUM_CORES; core++) begin
          review_wait_parked(core, number + 2, ok);
          if (!ok) return;
        end
      end else begin
        review_step(REVIEW_WAIT_TASKS, ok);
        if (!ok) return;
      end
      for (int core = 0; core < NUM_CORES; core++) begin
        review_read_interlock(core, after);
        check(after - at_park[core] == 32'(expected[core][number]),
              $sformatf("core %0d case %0d (%s): INTERLOCK rose by %0d, expected %0d", core, number, names[number],
                        after - at_park[core], expected[core][number]));
        at_park[core] = after;
      end
    end
    review_request(REVIEW_COMPARE);
  endtask
