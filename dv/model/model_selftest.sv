// check() widens every compared value to 64 bits
/* verilator lint_off WIDTHEXPAND */
module model_selftest;

  import pg_isa_pkg::*;
  import pg_model_pkg::*;

  localparam int TRACE = 60;
  localparam int HA = MFN_HI_A;
  localparam int HB = MFN_HI_B;
  localparam int US = MFN_UNSIGNED;

  int passed;
  int failed;
  bundle_t prog[$];
  pg_cluster_model m;

  // checking
  function automatic void check(string name, longint unsigned got, longint unsigned expected);
    if (got == expected) passed++;
    else begin
      failed++;
      $error("%s: got 0x%0h, expected 0x%0h", name, got, expected);
    end
  endfunction

  function automatic void check_text(string name, string got, string expected);
    if (got == expected) passed++;
    else begin
      failed++;
      $error("%s: got \"%s\", expected \"%s\"", name, got, expected);
    end
  endfunction

  function automatic void check_reg(int core, int r, bit [31:0] expected);
    check($sformatf("core %0d r%0d", core, r), m.regs(core, r), expected);
  endfunction

  function automatic void check_writes(int core, int r, int expected);
    check($sformatf("core %0d r%0d write count", core, r), m.reg_writes[core][r].size(), expected);
  endfunction

  function automatic string trace_text(int core);
    string text;
    text = "";
    for (int index = 0; index < m.reg_writes[core][TRACE].size(); index++) begin
      if (index != 0) text = {text, " "};
      text = {text, $sformatf("%0d", m.reg_writes[core][TRACE][index])};
    end
    return text;
  endfunction

  function automatic string pred_text(int core, int p);
    string text;
    text = "";
    for (int index = 0; index < m.pred_writes[core][p].size(); index++)
      text = {text, m.pred_writes[core][p][index] ? "1" : "0"};
    return text;
  endfunction

  // program building
  function automatic void fresh(int cores, int units, int registers, logic [191:0] ops);
    m = new(cores, units, registers, ops);
    prog.delete();
  endfunction

  function automatic void put(int address, int slot, slot_t s);
    while (prog.size() <= address) prog.push_back(bundle_nop());
    prog[address] = bundle_set(prog[address], slot, s);
  endfunction

  function automatic void mark(int first, int last);
    for (int address = first; address <= last; address++) put(address, 3, enc_movi(TRACE, address));
  endfunction

  function automatic int start(int core, int max_bundles);
    m.load_program(core, prog);
    m.start_core(core, 0);
    return m.run(max_bundles);
  endfunction

  // alu
  function automatic void test_alu();
    fresh(4, 6, 64, '0);
    put(0, 0, enc_movi(5, 'h1234));
    put(0, 1, enc_movi(1, -1));
    put(0, 2, enc_movi(2, 1));
    put(0, 3, enc_movi(3, 0));
    put(0, 4, enc_movi(4, -1));
    put(1, 0, enc_movi(6, 'h00F0));
    put(1, 1, enc_movhi(1, 'h7FFF));
    put(1, 3, enc_movhi(3, 'h8000));
    put(2, 0, enc_add(10, 1, 2));
    put(2, 1, enc_sub(11, 2, 4));
    put(2, 2, enc_sub(12, 3, 2));
    put(2, 3, enc_and_(13, 5, 6));
    put(2, 4, enc_or_(14, 5, 6));
    put(2, 5, enc_xor_(15, 5, 6));
    put(3, 0, enc_andn(16, 5, 6));
    put(3, 1, enc_min(17, 3, 2));
    put(3, 2, enc_max(18, 3, 2));
    put(3, 3, enc_minu(19, 3, 2));
    put(3, 4, enc_maxu(20, 3, 2));
    put(3, 5, enc_mov(21, 5));
    put(4, 0, enc_addi(22, 2, -512));
    put(4, 1, enc_addi(23, 1, 511));
    put(4, 2, enc_andi(24, 4, -16));
    put(4, 3, enc_ori(25, 2, 'h100));
    put(4, 4, enc_andi(26, 5, 'h0FF));
    put(4, 5, enc_movi(27, -32768));
    put(5, 0, enc_movi(28, 'h7FFF));
    put(5, 1, enc_mfsr(29, SR_CORE_ID));
    put(5, 2, enc_mfsr(30, SR_TASK_ID));
    put(5, 3, enc_mfsr(31, SR_EPC));
    put(5, 4, enc_mfsr(32, SR_CAUSE));
    put(5, 5, enc_mfsr(33, 9));
    put(6, 0, enc_mfsr(34, SR_CYCLE));
    put(6, 1, enc_cmp(COND_EQ, 1, 2, 2));
    put(6, 2, enc_cmp(COND_NE, 2, 2, 2));
    put(6, 3, enc_cmp(COND_LT, 3, 3, 2));
    put(6, 4, enc_cmp(COND_LTU, 4, 3, 2));
    put(6, 5, enc_cmp(COND_GE, 5, 3, 2));
    put(7, 0, enc_cmp(COND_GEU, 6, 3, 2));
    put(7, 1, enc_cmpi(COND_LT, 7, 4, 0));
    put(7, 2, enc_movhi(5, 'hABCD));
    put(8, 0, enc_cmpi(COND_EQ, 1, 4, -1));
    put(8, 1, enc_cmpi(COND_GEU, 2, 2, -1));
    put(8, 2, enc_cmp(COND_EQ, 0, 2, 2));
    put(8, 3, enc_cmpi(COND_GE, 5, 2, -512));
    put(9, 1, with_pred(enc_movi(40, 7), 3, 0));
    put(9, 2, with_pred(enc_movi(41, 8), 3, 1));
    put(9, 3, with_pred(enc_movi(42, 9), 2, 0));
    put(9, 4, with_pred(enc_movi(43, 10), 2, 1));
    put(9, 5, with_pred(enc_movi(44, 11), 0, 1));
    put(10, 0, enc_halt());
    check("alu bundles run", start(2, 100), 11);
    check("alu halted", m.halted[2], 1);
    check("alu bundles executed", m.bundles_executed[2], 11);
    check_reg(2, 1, 32'h7FFF_FFFF);
    check_reg(2, 3, 32'h8000_0000);
    check_reg(2, 10, 32'h8000_0000);
    check_reg(2, 11, 32'h0000_0002);
    check_reg(2, 12, 32'h7FFF_FFFF);
    check_reg(2, 13, 32'h0000_0030);
    check_reg(2, 14, 32'h0000_12F4);
    check_reg(2, 15, 32'h0000_12C4);
    check_reg(2, 16, 32'h0000_1204);
    check_reg(2, 17, 32'h8000_0000);
    check_reg(2, 18, 32'h0000_0001);
    check_reg(2, 19, 32'h0000_0001);
    check_reg(2, 20, 32'h8000_0000);
    check_reg(2, 21, 32'h0000_1234);
    check_reg(2, 22, 32'hFFFF_FE01);
    check_reg(2, 23, 32'h8000_01FE);
    check_reg(2, 24, 32'hFFFF_FFF0);
    check_reg(2, 25, 32'h0000_0101);
    check_reg(2, 26, 32'h0000_0034);
    check_reg(2, 27, 32'hFFFF_8000);
    check_reg(2, 28, 32'h0000_7FFF);
    check_reg(2, 29, 32'h0000_0002);
    check_reg(2, 30, 32'h0000_0000);
    check_reg(2, 31, 32'h0000_0000);
    check_reg(2, 32, 32'h0000_0000);
    check_reg(2, 33, 32'h0000_0000);
    check_reg(2, 40, 32'h0000_0007);
    check_reg(2, 43, 32'h0000_000A);
    check_writes(2, 41, 0);
    check_writes(2, 42, 0);
    check_writes(2, 44, 0);
    check_writes(2, 5, 2);
    check("r5 first write", m.reg_writes[2][5][0], 32'h0000_1234);
    check("movhi reads rd", m.reg_writes[2][5][1], 32'hABCD_1234);
    check("mfsr core id comparable", m.reg_write_known[2][29][0], 1);
    check("mfsr cycle not comparable", m.reg_write_known[2][34][0], 0);
    check_text("p1 writes", pred_text(2, 1), "11");
    check_text("p2 writes", pred_text(2, 2), "00");
    check_text("p3 writes", pred_text(2, 3), "1");
    check_text("p4 writes", pred_text(2, 4), "0");
    check_text("p5 writes", pred_text(2, 5), "01");
    check_text("p6 writes", pred_text(2, 6), "1");
    check_text("p7 writes", pred_text(2, 7), "1");
    check("p0 writes dropped", m.pred_writes[2][0].size(), 0);
    check("other cores idle", m.bundles_executed[0] + m.bundles_executed[1] + m.bundles_executed[3], 0);
  endfunction

  // shifter, on units 0, 2 and 3 of the default mix
  function automatic void test_shift();
    fresh(1, 6, 64, '0);
    put(0, 0, enc_movi(1, 1));
    put(0, 1, enc_movi(2, 0));
    put(0, 2, enc_movi(3, 0));
    put(0, 3, enc_movi(4, 0));
    put(0, 4, enc_movi(5, 3));
    put(0, 5, enc_movi(6, 33));
    put(1, 0, enc_movhi(1, 'h8000));
    put(1, 1, enc_movhi(2, 'h4000));
    put(1, 2, enc_movhi(3, 'hC000));
    put(1, 3, enc_movhi(4, 'hA000));
    put(1, 4, enc_movi(7, 1000));
    put(1, 5, enc_movi(8, -1000));
    put(2, 0, enc_movi(9, 5));
    put(2, 1, enc_movi(10, -5));
    put(3, 0, enc_shli(20, 5, 31));
    put(3, 2, enc_shri(21, 1, 31));
    put(3, 3, enc_srai(22, 1, 31));
    put(4, 0, enc_rori(23, 1, 1));
    put(4, 2, enc_rori(24, 1, 0));
    put(4, 3, enc_sshli(25, 2, 1));
    put(5, 0, enc_sshli(26, 3, 1));
    put(5, 2, enc_sshli(27, 4, 1));
    put(5, 3, enc_sshli(28, 5, 2));
    put(6, 0, enc_sshl(29, 2, 6));
    put(6, 2, enc_shl(30, 5, 6));
    put(6, 3, enc_shr(31, 1, 6));
    put(7, 0, enc_sra(32, 1, 6));
    put(7, 2, enc_ror(33, 1, 6));
    put(7, 3, enc_sat(34, 7, 7));
    put(8, 0, enc_sat(35, 8, 7));
    put(8, 2, enc_sat(36, 8, 31));
    put(8, 3, enc_sat(37, 9, 0));
    put(9, 0, enc_sat(38, 10, 0));
    put(9, 2, enc_sat(39, 7, 15));
    put(9, 3, enc_sshli(40, 10, 29));
    put(10, 0, enc_sshli(41, 1, 0));
    put(10, 2, enc_sat(42, 7, 9));
    put(10, 3, enc_srai(43, 8, 4));
    put(11, 0, enc_halt());
    void'(start(0, 100));
    check("shift exceptions", m.exception_count[0], 0);
    check_reg(0, 20, 32'h8000_0000);
    check_reg(0, 21, 32'h0000_0001);
    check_reg(0, 22, 32'hFFFF_FFFF);
    check_reg(0, 23, 32'hC000_0000);
    check_reg(0, 24, 32'h8000_0001);
    check_reg(0, 25, 32'h7FFF_FFFF);
    check_reg(0, 26, 32'h8000_0000);
    check_reg(0, 27, 32'h8000_0000);
    check_reg(0, 28, 32'h0000_000C);
    check_reg(0, 29, 32'h7FFF_FFFF);
    check_reg(0, 30, 32'h0000_0006);
    check_reg(0, 31, 32'h4000_0000);
    check_reg(0, 32, 32'hC000_0000);
    check_reg(0, 33, 32'hC000_0000);
    check_reg(0, 34, 32'h0000_007F);
    check_reg(0, 35, 32'hFFFF_FF80);
    check_reg(0, 36, 32'hFFFF_FC18);
    check_reg(0, 37, 32'h0000_0000);
    check_reg(0, 38, 32'hFFFF_FFFF);
    check_reg(0, 39, 32'h0000_03E8);
    check_reg(0, 40, 32'h8000_0000);
    check_reg(0, 41, 32'h8000_0001);
    check_reg(0, 42, 32'h0000_01FF);
    check_reg(0, 43, 32'hFFFF_FFC1);
  endfunction

  // multiply-accumulate, on every unit of the default mix
  function automatic void test_mac();
    fresh(1, 6, 64, '0);
    put(0, 0, enc_movi(1, -1));
    put(0, 1, enc_movi(2, 2));
    put(0, 2, enc_movi(3, -32768));
    put(0, 3, enc_movi(5, -1));
    put(0, 4, enc_movi(6, 3));
    put(0, 5, enc_movi(7, -3));
    put(1, 0, enc_movhi(1, 3));
    put(1, 1, enc_movhi(2, 'h8000));
    put(1, 3, enc_movhi(5, 'h7FFF));
    put(2, 0, enc_mul(10, 1, 2, 0));
    put(2, 1, enc_mul(11, 1, 2, US));
    put(2, 2, enc_mul(12, 1, 2, HA));
    put(2, 3, enc_mul(13, 1, 2, HB));
    put(2, 4, enc_mul(14, 1, 2, HA | HB | US));
    put(2, 5, enc_movi(8, -1));
    put(3, 0, enc_mul(15, 3, 3, 0));
    put(3, 1, enc_mul(16, 3, 3, HA | HB));
    put(3, 2, enc_mul(17, 3, 3, US));
    put(3, 3, enc_mul(18, 1, 1, US));
    put(3, 4, enc_mul(19, 1, 1, HB | US));
    put(4, 0, enc_macz(0, 1, 2, 0));
    put(4, 1, enc_macz(1, 1, 1, US));
    put(4, 2, enc_accwr(2, 2));
    put(4, 3, enc_accwr(3, 5));
    put(5, 0, enc_mac(0, 3, 3, 0));
    put(5, 1, enc_msu(1, 1, 2, US));
    put(5, 2, enc_mac(2, 1, 2, 0));
    put(5, 3, enc_mac(3, 1, 1, US));
    put(5, 4, enc_accrd(20, 0, 0, 0, 0));
    put(6, 0, enc_accrd(21, 0, 0, 0, 0));
    put(6, 1, enc_accrd(22, 1, 4, 0, 0));
    put(6, 2, enc_accrd(23, 2, 0, 0, 1));
    put(6, 3, enc_accrd(24, 3, 0, 0, 1));
    put(6, 4, enc_accrd(25, 3, 0, 0, 0));
    put(7, 0, enc_accwr(0, 6));
    put(7, 1, enc_accwr(1, 7));
    put(7, 2, enc_accwr(2, 15));
    put(7, 3, enc_accwr(3, 0));
    put(8, 0, enc_accrd(26, 0, 1, 1, 0));
    put(8, 1, enc_accrd(27, 0, 1, 0, 0));
    put(8, 2, enc_accrd(28, 1, 1, 1, 0));
    put(8, 3, enc_accrd(29, 1, 1, 0, 0));
    put(8, 4, enc_accrd(30, 0, 0, 1, 0));
    for (int address = 9; address <= 11; address++) begin
      put(address, 0, enc_mac(2, 3, 3, 0));
      put(address, 1, enc_msu(3, 3, 3, 0));
    end
    put(12, 0, enc_msu(3, 3, 3, 0));
    put(12, 1, enc_accrd(31, 2, 0, 0, 1));
    put(12, 2, enc_accrd(32, 2, 0, 0, 0));
    put(12, 3, enc_accrd(33, 2, 4, 0, 1));
    put(13, 1, enc_accrd(34, 3, 0, 0, 1));
    put(13, 2, enc_accrd(35, 3, 31, 0, 0));
    put(13, 3, enc_accwr(0, 8));
    put(13, 0, enc_accrd(42, 2, 31, 1, 0));
    put(13, 4, enc_accrd(41, 1, 2, 1, 0));
    put(14, 0, enc_loop(0, 512, 3));
    put(17, 1, enc_mac(0, 3, 3, 0));
    put(18, 0, enc_accrd(36, 0, 0, 0, 0));
    put(18, 1, enc_accrd(37, 0, 0, 0, 1));
    put(18, 2, enc_accrd(38, 0, 1, 1, 0));
    put(18, 3, enc_accrd(39, 0, 1, 1, 1));
    put(18, 4, enc_accrd(40, 0, 8, 0, 0));
    put(19, 0, enc_halt());
    void'(start(0, 2000));
    check("mac exceptions", m.exception_count[0], 0);
    check("mac halted", m.halted[0], 1);
    check_reg(0, 10, 32'hFFFF_FFFE);
    check_reg(0, 11, 32'h0001_FFFE);
    check_reg(0, 12, 32'h0000_0006);
    check_reg(0, 13, 32'h0000_8000);
    check_reg(0, 14, 32'h0001_8000);
    check_reg(0, 15, 32'h4000_0000);
    check_reg(0, 16, 32'h0000_0001);
    check_reg(0, 17, 32'h4000_0000);
    check_reg(0, 18, 32'hFFFE_0001);
    check_reg(0, 19, 32'h0002_FFFD);
    check("a0 after macz", m.acc_writes[0][0][0], 40'hFF_FFFF_FFFE);
    check("a1 after macz unsigned", m.acc_writes[0][1][0], 40'h00_FFFE_0001);
    check("a2 after accwr", m.acc_writes[0][2][0], 40'hFF_8000_0002);
    check("a3 after accwr", m.acc_writes[0][3][0], 40'h00_7FFF_FFFF);
    check("a0 after mac", m.acc_writes[0][0][1], 40'h00_3FFF_FFFE);
    check("a1 after msu", m.acc_writes[0][1][1], 40'h00_FFFC_0003);
    check("a2 after mac", m.acc_writes[0][2][1], 40'hFF_8000_0000);
    check("a3 after mac", m.acc_writes[0][3][1], 40'h01_7FFE_0000);
    check_reg(0, 20, 32'hFFFF_FFFE);
    check_reg(0, 21, 32'h3FFF_FFFE);
    check_reg(0, 22, 32'h0FFF_C000);
    check_reg(0, 23, 32'h8000_0000);
    check_reg(0, 24, 32'h7FFF_FFFF);
    check_reg(0, 25, 32'h7FFE_0000);
    check_reg(0, 26, 32'h0000_0002);
    check_reg(0, 27, 32'h0000_0001);
    check_reg(0, 28, 32'hFFFF_FFFF);
    check_reg(0, 29, 32'hFFFF_FFFE);
    check_reg(0, 30, 32'h0000_0003);
    check("a2 after three macs", m.acc_writes[0][2][5], 40'h01_0000_0000);
    check("a3 after four msus", m.acc_writes[0][3][6], 40'hFF_0000_0000);
    check_reg(0, 31, 32'h7FFF_FFFF);
    check_reg(0, 32, 32'h0000_0000);
    check_reg(0, 33, 32'h1000_0000);
    check_reg(0, 34, 32'h8000_0000);
    check_reg(0, 35, 32'hFFFF_FFFE);
    check_reg(0, 41, 32'hFFFF_FFFF);
    check_reg(0, 42, 32'h0000_0002);
    check("a0 writes", m.acc_writes[0][0].size(), 516);
    check("a0 wraps to 2^39 - 1", m.accumulator(0, 0), 40'h7F_FFFF_FFFF);
    check_reg(0, 36, 32'hFFFF_FFFF);
    check_reg(0, 37, 32'h7FFF_FFFF);
    check_reg(0, 38, 32'h0000_0000);
    check_reg(0, 39, 32'h8000_0000);
    check_reg(0, 40, 32'h7FFF_FFFF);
  endfunction

  // loads and stores, on slots 4 and 5
  function automatic void test_memory();
    fresh(4, 6, 64, '0);
    m.ext_write32(32'h4000_0020, 32'hCAFE_F00D);
    m.ext_write32(32'h4000_1000, 32'h1234_5678);
    m.ext_error_addr(32'h4000_1000, 2);
    put(0, 0, enc_movi(1, 'h100));
    put(0, 1, enc_movi(2, 'h7F01));
    put(0, 2, enc_movi(3, 'h3344));
    put(0, 3, enc_movi(5, -4));
    put(0, 4, enc_movi(6, 'h10));
    put(0, 5, enc_movi(7, 'h1000));
    put(1, 0, enc_movhi(2, 'h80FF));
    put(1, 1, enc_movhi(3, 'h1122));
    put(1, 2, enc_movhi(5, 0));
    put(1, 3, enc_movhi(6, 'h4000));
    put(1, 4, enc_movhi(7, 'h4000));
    put(1, 5, enc_addi(4, 1, 16));
    put(2, 4, enc_stw(2, 1, 0));
    put(2, 5, enc_stw(3, 1, 8));
    put(3, 4, enc_ldb(10, 1, 0));
    put(3, 5, enc_ldb(11, 1, 1));
    put(4, 4, enc_ldb(12, 1, 2));
    put(4, 5, enc_ldb(13, 1, 3));
    put(5, 4, enc_ldbu(14, 1, 2));
    put(5, 5, enc_ldbu(15, 1, 3));
    put(6, 4, enc_ldh(16, 1, 0));
    put(6, 5, enc_ldh(17, 1, 2));
    put(7, 4, enc_ldhu(18, 1, 2));
    put(7, 5, enc_ldh(19, 1, 3));
    put(8, 4, enc_ldw(20, 1, 3));
    put(8, 5, enc_ldw(21, 1, 9));
    put(9, 4, enc_sth(3, 1, 2));
    put(9, 5, enc_stb(3, 1, 11));
    put(10, 4, enc_ldw(22, 1, 0));
    put(10, 5, enc_ldw(23, 1, 8));
    put(11, 4, enc_ldw(24, 4, -16));
    put(11, 5, enc_stw(3, 5, 0));
    put(12, 4, enc_stw(3, 6, 4));
    put(12, 5, enc_stb(2, 6, 'h13));
    put(13, 4, enc_ldw(30, 6, 16));
    put(13, 5, enc_ldbu(31, 6, 4));
    put(14, 4, enc_ldw(32, 7, 0));
    put(14, 5, enc_stw(3, 7, 4));
    put(15, 0, enc_movi(40, 'h40));
    put(15, 1, enc_movi(41, 'h40));
    put(15, 2, enc_movi(42, 0));
    put(15, 3, enc_movi(43, 0));
    put(15, 4, enc_movi(44, 0));
    put(16, 0, enc_movhi(40, 'h1010));
    put(16, 1, enc_movhi(41, 'h1810));
    put(16, 2, enc_movhi(42, 'h2000));
    put(16, 3, enc_movhi(43, 'h3000));
    put(16, 4, enc_movhi(44, 'h0800));
    put(17, 4, enc_stw(3, 40, 0));
    put(17, 5, enc_stb(3, 40, 4));
    put(18, 4, enc_ldw(33, 41, 0));
    put(18, 5, enc_ldw(34, 42, 4));
    put(19, 4, enc_ldw(35, 42, 24));
    put(19, 5, enc_ldw(36, 43, 0));
    put(20, 4, enc_ldw(37, 43, 4));
    put(20, 5, enc_ldw(38, 44, 0));
    put(21, 0, enc_halt());
    void'(start(0, 100));
    check("memory exceptions", m.exception_count[0], 0);
    check_reg(0, 10, 32'h0000_0001);
    check_reg(0, 11, 32'h0000_007F);
    check_reg(0, 12, 32'hFFFF_FFFF);
    check_reg(0, 13, 32'hFFFF_FF80);
    check_reg(0, 14, 32'h0000_00FF);
    check_reg(0, 15, 32'h0000_0080);
    check_reg(0, 16, 32'h0000_7F01);
    check_reg(0, 17, 32'hFFFF_80FF);
    check_reg(0, 18, 32'h0000_80FF);
    check_reg(0, 19, 32'hFFFF_80FF);
    check_reg(0, 20, 32'h80FF_7F01);
    check_reg(0, 21, 32'h1122_3344);
    check_reg(0, 22, 32'h3344_7F01);
    check_reg(0, 23, 32'h4422_3344);
    check_reg(0, 24, 32'h3344_7F01);
    check("dtcm top word", m.dtcm_read32(0, 'hFFFC), 32'h1122_3344);
    check("axi writes of core 0", m.axi_writes[0].size(), 3);
    if (m.axi_writes[0].size() == 3) begin
      check("axi word address", m.axi_writes[0][0].addr, 32'h4000_0010);
      check("axi word data", m.axi_writes[0][0].data[63:32], 32'h1122_3344);
      check("axi word other lanes", m.axi_writes[0][0].data[127:64] == 0 && m.axi_writes[0][0].data[31:0] == 0, 1);
      check("axi word strobes", m.axi_writes[0][0].strb, 16'h00F0);
      check("axi byte address", m.axi_writes[0][1].addr, 32'h4000_0020);
      check("axi byte data", m.axi_writes[0][1].data[31:24], 8'h01);
      check("axi byte strobes", m.axi_writes[0][1].strb, 16'h0008);
      check("axi error line address", m.axi_writes[0][2].addr, 32'h4000_1000);
      check("axi error line strobes", m.axi_writes[0][2].strb, 16'h00F0);
    end
    check("transfer controller wrote nothing", m.axi_writes[8].size(), 0);
    check_reg(0, 30, 32'h01FE_F00D);
    check_reg(0, 31, 32'h0000_0044);
    check_reg(0, 32, 32'h0000_0000);
    check_writes(0, 32, 1);
    check("error line keeps its data", m.ext_read32(32'h4000_1000), 32'h1234_5678);
    check("store to error line dropped", m.ext_read32(32'h4000_1004), 32'h0000_0000);
    check("external word written", m.ext_read32(32'h4000_0014), 32'h1122_3344);
    check("remote word store", m.dtcm_read32(1, 'h40), 32'h1122_3344);
    check("remote byte store refused", m.dtcm_read32(1, 'h44), 32'h0000_0000);
    check_reg(0, 33, 32'h1122_3344);
    check_reg(0, 34, prog[0][63:32]);
    check_reg(0, 35, 32'h0000_0000);
    check_reg(0, 36, 32'h5047_0100);
    check_reg(0, 37, 32'h0010_4064);
    check_reg(0, 38, 32'h0000_0000);
    check("bus errors", m.bus_error_count[0], 4);
  endfunction

  // bundle semantics
  function automatic void test_bundle();
    fresh(1, 6, 64, '0);
    m.dtcm_write32(0, 'h200, 32'hAAAA_0000);
    put(0, 0, enc_movi(1, 11));
    put(0, 1, enc_movi(2, 22));
    put(0, 2, enc_movi(5, 'h200));
    put(0, 3, enc_movi(7, 'h300));
    put(0, 4, enc_movi(8, -21846));
    put(0, 5, enc_movi(9, 'h55));
    put(1, 0, enc_mov(1, 2));
    put(1, 1, enc_mov(2, 1));
    put(1, 2, enc_cmpi(COND_EQ, 2, 2, 22));
    put(1, 3, with_pred(enc_movi(3, 5), 2, 0));
    put(1, 4, enc_movhi(8, 'hAAAA));
    put(2, 4, enc_ldw(6, 5, 0));
    put(2, 5, enc_stw(1, 5, 0));
    put(3, 4, enc_stw(2, 5, 4));
    put(3, 5, enc_ldw(10, 5, 4));
    put(4, 4, enc_stw(8, 7, 0));
    put(4, 5, enc_stb(9, 7, 1));
    put(5, 4, enc_stb(9, 7, 4));
    put(5, 5, enc_stw(8, 7, 4));
    put(6, 4, enc_sth(8, 7, 8));
    put(6, 5, enc_stb(9, 7, 9));
    put(7, 0, with_pred(enc_movi(3, 6), 2, 0));
    put(8, 0, enc_halt());
    void'(start(0, 100));
    check_reg(0, 1, 22);
    check_reg(0, 2, 11);
    check_writes(0, 3, 1);
    check_reg(0, 3, 6);
    check_reg(0, 6, 32'hAAAA_0000);
    check_reg(0, 10, 32'h0000_0000);
    check_writes(0, 10, 1);
    check("store after load", m.dtcm_read32(0, 'h200), 22);
    check("store before load", m.dtcm_read32(0, 'h204), 11);
    check("word then byte", m.dtcm_read32(0, 'h300), 32'hAAAA_55AA);
    check("byte then word", m.dtcm_read32(0, 'h304), 32'hAAAA_AAAA);
    check("half then byte", m.dtcm_read32(0, 'h308), 32'h0000_55AA);
  endfunction

  // branches
  function automatic void test_branch();
    fresh(1, 6, 64, '0);
    mark(0, 6);
    put(0, 0, enc_br(5));
    put(6, 0, enc_halt());
    void'(start(0, 100));
    check_text("branch delay slots", trace_text(0), "0 1 2 5 6");

    fresh(1, 6, 64, '0);
    mark(0, 21);
    put(0, 0, enc_br(10));
    put(1, 0, enc_br(19));
    put(21, 0, enc_halt());
    void'(start(0, 100));
    check_text("branch in first delay slot", trace_text(0), "0 1 2 10 20 21");

    fresh(1, 6, 64, '0);
    mark(0, 21);
    put(0, 0, enc_br(10));
    put(2, 0, enc_br(18));
    put(21, 0, enc_halt());
    void'(start(0, 100));
    check_text("branch in second delay slot", trace_text(0), "0 1 2 10 11 20 21");

    fresh(1, 6, 64, '0);
    mark(0, 13);
    put(0, 1, enc_cmpi(COND_EQ, 1, 0, 1));
    put(3, 0, with_pred(enc_br(10), 1, 0));
    put(4, 0, enc_call(20, 6));
    put(7, 0, enc_halt());
    put(11, 0, enc_jr(20));
    void'(start(0, 100));
    check_text("call and return", trace_text(0), "0 1 2 3 4 5 6 10 11 12 13 7");
    check_reg(0, 20, 7);

    fresh(1, 6, 64, '0);
    mark(0, 2);
    mark(1023, 1023);
    put(0, 0, enc_br(-1));
    put(1023, 0, enc_halt());
    void'(start(0, 100));
    check_text("branch target wraps", trace_text(0), "0 1 2 1023");

    fresh(1, 6, 64, '0);
    mark(0, 5);
    put(0, 0, enc_br(5));
    put(1, 0, enc_halt());
    check("halt in delay slot", start(0, 100), 2);
    check_text("halt drops the branch", trace_text(0), "0 1");
    check("halted", m.halted[0], 1);

    fresh(1, 6, 64, '0);
    mark(0, 1);
    put(0, 0, with_pred(enc_halt(), 0, 1));
    put(1, 0, enc_halt());
    void'(start(0, 100));
    check_text("predicated-off halt", trace_text(0), "0 1");
  endfunction

  // loops
  function automatic void test_loop();
    fresh(1, 6, 64, '0);
    mark(0, 5);
    put(0, 0, enc_loop(0, 3, 4));
    put(5, 0, enc_halt());
    void'(start(0, 100));
    check_text("loop of three", trace_text(0), "0 1 2 3 4 3 4 3 4 5");

    fresh(1, 6, 64, '0);
    mark(0, 7);
    put(0, 0, enc_loop(0, 2, 6));
    put(3, 0, enc_loop(1, 2, 3));
    put(7, 0, enc_halt());
    void'(start(0, 100));
    check_text("inner loop ends on outer end", trace_text(0), "0 1 2 3 4 5 6 6 3 4 5 6 6 7");

    fresh(1, 6, 64, '0);
    mark(0, 4);
    put(0, 0, enc_loop(1, 0, 3));
    put(4, 0, enc_halt());
    void'(start(0, 100));
    check_text("loop count zero", trace_text(0), "0 1 2 3 4");

    fresh(1, 6, 64, '0);
    mark(0, 10);
    put(0, 0, enc_loop(0, 2, 5));
    put(4, 0, enc_br(6));
    put(10, 0, enc_halt());
    void'(start(0, 100));
    check_text("loop end in a delay slot", trace_text(0), "0 1 2 3 4 5 3 10");

    fresh(1, 6, 64, '0);
    mark(0, 14);
    put(0, 0, enc_loop(0, 3, 5));
    put(0, 1, enc_cmpi(COND_EQ, 1, 0, 0));
    put(3, 0, with_pred(enc_br(9), 1, 0));
    put(12, 0, enc_br(-7));
    put(12, 1, enc_cmpi(COND_EQ, 1, 0, 1));
    put(6, 0, enc_halt());
    void'(start(0, 100));
    check_text("branch at loop end keeps the count", trace_text(0), "0 1 2 3 4 5 12 13 14 5 3 4 5 3 4 5 6");

    fresh(1, 6, 64, '0);
    mark(0, 6);
    put(0, 1, enc_movi(5, 3));
    put(1, 1, enc_movhi(5, 1));
    put(2, 0, enc_loopr(1, 5, 3));
    put(6, 0, enc_halt());
    void'(start(0, 100));
    check_text("loopr takes the low half", trace_text(0), "0 1 2 3 4 5 5 5 6");
  endfunction

  // exceptions
  function automatic void test_exception();
    fresh(1, 6, 64, '0);
    m.set_vbase(0, 20);
    mark(0, 24);
    put(0, 0, enc_br(8));
    put(2, 1, enc_movi(20, 99));
    put(2, 2, enc_raw(6, 0, 1, 1, 1, 0));
    put(20, 1, enc_mfsr(11, SR_EPC));
    put(20, 2, enc_mfsr(12, SR_CAUSE));
    put(21, 1, enc_addi(13, 11, 1));
    put(22, 0, enc_jr(13));
    put(4, 0, enc_halt());
    void'(start(0, 100));
    check_text("exception path", trace_text(0), "0 1 20 21 22 23 24 3 4");
    check_reg(0, 11, 2);
    check_reg(0, 12, 1);
    check_writes(0, 20, 0);
    check("epc", m.epc[0], 2);
    check("cause", m.cause[0], 1);
    check("exception count", m.exception_count[0], 1);
    check("bundles executed", m.bundles_executed[0], 9);

    fresh(1, 6, 64, '0);
    mark(0, 0);
    mark(960, 962);
    put(1, 0, enc_raw(7, 0, 0, 0, 0, 0));
    put(960, 0, enc_reti());
    check("reti run", start(0, 9), 9);
    check_text("reti to the illegal bundle", trace_text(0), "0 960 961 962 960 961 962");
    check("reti exception count", m.exception_count[0], 2);
    check("reti epc", m.epc[0], 1);
    check("still running", m.running[0], 1);
  endfunction

  // one bundle followed by a halt, with the vector base on a second halt
  function automatic void expect_illegal(string name, int units, int registers, logic [191:0] ops, bundle_t bundle,
                                         bit illegal);
    fresh(1, units, registers, ops);
    m.set_vbase(0, 5);
    prog.push_back(bundle);
    put(1, 0, enc_halt());
    put(5, 0, enc_halt());
    void'(start(0, 10));
    check({name, illegal ? " is illegal" : " is legal"}, m.exception_count[0], illegal ? 1 : 0);
    if (illegal) check({name, " writes nothing"}, m.reg_writes[0][1].size() + m.reg_writes[0][5].size(), 0);
    if (m.exception_reason[0] != "") $display("  %s: %s", name, m.exception_reason[0]);
  endfunction

  function automatic bundle_t one(int slot, slot_t s);
    return bundle_set(bundle_nop(), slot, s);
  endfunction

  function automatic bundle_t two(int slot_a, slot_t a, int slot_b, slot_t b);
    return bundle_set(bundle_set(bundle_nop(), slot_a, a), slot_b, b);
  endfunction

  function automatic void test_illegal();
    logic [191:0] mix;
    expect_illegal("class 6", 6, 64, '0, two(1, enc_movi(5, 1), 2, enc_raw(6, 0, 1, 1, 1, 0)), 1);
    expect_illegal("class 7", 6, 64, '0, one(0, enc_raw(7, 0, 0, 0, 0, 0)), 1);
    expect_illegal("alu fn 12", 6, 64, '0, one(1, enc_raw(CLASS_ALU, ALU_RR, 1, 2, 3, 12)), 1);
    expect_illegal("alu fn 15", 6, 64, '0, one(1, enc_raw(CLASS_ALU, ALU_RR, 1, 2, 3, 15)), 1);
    expect_illegal("cmp cond 6", 6, 64, '0, one(1, enc_raw(CLASS_ALU, ALU_CMP, 6 * 8 + 1, 2, 3, 0)), 1);
    expect_illegal("cmpi cond 7", 6, 64, '0, one(1, enc_cmpi(7, 1, 2, 5)), 1);
    expect_illegal("shift op 3", 6, 64, '0, one(0, enc_raw(CLASS_SHIFT, 3, 1, 2, 3, 0)), 1);
    expect_illegal("shift op 7", 6, 64, '0, one(0, enc_raw(CLASS_SHIFT, 7, 1, 2, 3, 0)), 1);
    expect_illegal("shift fn 5", 6, 64, '0, one(0, enc_raw(CLASS_SHIFT, SHIFT_RR, 1, 2, 3, 5)), 1);
    expect_illegal("shift immediate fn 15", 6, 64, '0, one(2, enc_raw(CLASS_SHIFT, SHIFT_RI, 1, 2, 3, 15)), 1);
    expect_illegal("sat with fn 15", 6, 64, '0, one(2, enc_raw(CLASS_SHIFT, SHIFT_SAT, 1, 2, 3, 15)), 0);
    expect_illegal("mac op 6", 6, 64, '0, one(0, enc_raw(CLASS_MAC, 6, 1, 2, 3, 0)), 1);
    expect_illegal("mac op 7", 6, 64, '0, one(1, enc_raw(CLASS_MAC, 7, 1, 2, 3, 0)), 1);
    expect_illegal("ctrl op 7", 6, 64, '0, one(0, enc_raw(CLASS_CTRL, 7, 0, 0, 0, 0)), 1);
    expect_illegal("branch in slot 1", 6, 64, '0, one(1, enc_br(3)), 1);
    expect_illegal("halt in slot 5", 6, 64, '0, one(5, enc_halt()), 1);
    expect_illegal("load in slot 3", 6, 64, '0, one(3, enc_ldw(1, 0, 0)), 1);
    expect_illegal("store in slot 0", 6, 64, '0, one(0, enc_stw(1, 0, 0)), 1);
    expect_illegal("shift on unit 1", 6, 64, '0, one(1, enc_shli(1, 2, 3)), 1);
    expect_illegal("mac on a unit without one", 6, 64, 192'o157757, one(5, enc_mul(1, 2, 3, 0)), 1);
    expect_illegal("accrd on a unit without a mac", 6, 64, 192'o157757, one(5, enc_accrd(1, 0, 0, 0, 0)), 1);
    expect_illegal("mac on unit 5", 6, 64, '0, one(5, enc_mul(1, 2, 3, 0)), 0);
    expect_illegal("two alu writes", 6, 64, '0, two(1, enc_add(5, 1, 2), 2, enc_movi(5, 3)), 1);
    expect_illegal("load and alu write", 6, 64, '0, two(1, enc_add(5, 1, 2), 4, enc_ldw(5, 0, 0)), 1);
    expect_illegal("call and alu write", 6, 64, '0, two(0, enc_call(5, 4), 1, enc_movi(5, 3)), 1);
    expect_illegal("mul and accrd write", 6, 64, '0, two(0, enc_mul(5, 1, 2, 0), 1, enc_accrd(5, 0, 0, 0, 0)), 1);
    expect_illegal("two predicate writes", 6, 64, '0, two(1, enc_cmp(COND_EQ, 3, 1, 2), 2, enc_cmpi(COND_NE, 3, 1, 0)), 1);
    expect_illegal("two p0 writes", 6, 64, '0, two(1, enc_cmp(COND_EQ, 0, 1, 2), 2, enc_cmpi(COND_NE, 0, 1, 0)), 1);
    expect_illegal("two accumulator writes", 6, 64, '0, two(0, enc_mac(1, 1, 2, 0), 1, enc_macz(1, 1, 2, 0)), 1);
    expect_illegal("accwr and msu", 6, 64, '0, two(2, enc_accwr(2, 1), 3, enc_msu(2, 1, 2, 0)), 1);
    expect_illegal("predicated-off duplicate", 6, 64, '0,
                   two(1, with_pred(enc_movi(5, 1), 0, 1), 2, with_pred(enc_movi(5, 2), 0, 1)), 1);
    expect_illegal("loop end 2", 6, 64, '0, one(0, enc_loop(0, 4, 2)), 1);
    expect_illegal("loopr end 0", 6, 64, '0, one(0, enc_loopr(1, 1, 0)), 1);
    expect_illegal("two predicates", 6, 64, '0, two(1, enc_cmp(COND_EQ, 3, 1, 2), 2, enc_cmpi(COND_NE, 4, 1, 0)), 0);
    expect_illegal("two stores to one word", 6, 64, '0, two(4, enc_stw(1, 0, 0), 5, enc_stw(2, 0, 0)), 0);
    expect_illegal("nop with stray bits", 6, 64, '0, one(2, 32'h1FFF_FFFF), 0);
    expect_illegal("loop end 3", 6, 64, '0, one(0, enc_loop(0, 1, 3)), 0);

    expect_illegal("rd 32", 6, 32, '0, one(1, enc_add(32, 1, 2)), 1);
    expect_illegal("ra 40", 6, 32, '0, one(1, enc_add(1, 40, 2)), 1);
    expect_illegal("rb 63", 6, 32, '0, one(1, enc_add(1, 2, 63)), 1);
    expect_illegal("mov ra 33", 6, 32, '0, one(1, enc_mov(1, 33)), 1);
    expect_illegal("movhi rd 35", 6, 32, '0, one(1, enc_movhi(35, 1)), 1);
    expect_illegal("store data 33", 6, 32, '0, one(4, enc_stw(33, 1, 0)), 1);
    expect_illegal("load base 36", 6, 32, '0, one(5, enc_ldw(1, 36, 0)), 1);
    expect_illegal("jr 32", 6, 32, '0, one(0, enc_jr(32)), 1);
    expect_illegal("loopr 40", 6, 32, '0, one(0, enc_loopr(0, 40, 5)), 1);
    expect_illegal("call 32", 6, 32, '0, one(0, enc_call(32, 4)), 1);
    expect_illegal("mul rb 33", 6, 32, '0, one(1, enc_mul(1, 2, 33, 0)), 1);
    expect_illegal("mac ra 34", 6, 32, '0, one(1, enc_mac(0, 34, 1, 0)), 1);
    expect_illegal("accwr ra 50", 6, 32, '0, one(1, enc_accwr(0, 50)), 1);
    expect_illegal("sat ra 40", 6, 32, '0, one(0, enc_sat(1, 40, 3)), 1);
    expect_illegal("shli ra 33", 6, 32, '0, one(0, enc_shli(1, 33, 3)), 1);
    expect_illegal("cmp field 32", 6, 32, '0, one(1, enc_cmp(COND_LTU, 0, 1, 2)), 0);
    expect_illegal("mfsr index 40", 6, 32, '0, one(1, enc_mfsr(1, 40)), 0);
    expect_illegal("accrd source field 63", 6, 32, '0, one(0, enc_raw(CLASS_MAC, MAC_ACCRD, 1, 63, 0, 0)), 0);
    expect_illegal("mac accumulator field 63", 6, 32, '0, one(0, enc_raw(CLASS_MAC, MAC_MAC, 63, 1, 2, 0)), 0);
    expect_illegal("addi immediate over rb", 6, 32, '0, one(1, enc_addi(1, 2, -1)), 0);

    expect_illegal("two units, load in slot 0", 2, 64, '0, one(0, enc_ldw(1, 0, 0)), 0);
    expect_illegal("two units, shift in slot 1", 2, 64, '0, one(1, enc_shli(1, 2, 3)), 0);
    expect_illegal("two units, mac in slot 1", 2, 64, '0, one(1, enc_mul(1, 2, 3, 0)), 0);
    expect_illegal("two units, mac in slot 1 without one", 2, 64, 192'o37, one(1, enc_mul(1, 2, 3, 0)), 1);

    // unit 0 ALU only, unit 1 all three, unit 2 ALU only
    mix = '0;
    mix[2:0] = 3'b001;
    mix[5:3] = 3'b111;
    mix[8:6] = 3'b001;
    expect_illegal("mix, shift on unit 0", 3, 64, mix, one(0, enc_shli(1, 2, 3)), 1);
    expect_illegal("mix, shift on unit 1", 3, 64, mix, one(1, enc_shli(1, 2, 3)), 0);
    expect_illegal("mix, mac on unit 2", 3, 64, mix, one(2, enc_mul(1, 2, 3, 0)), 1);
    expect_illegal("mix, store in slot 1", 3, 64, mix, one(1, enc_stw(1, 0, 0)), 0);
  endfunction

  // boot
  function automatic void write_image(bit [31:0] base, int bundle, int slot, bit [31:0] word);
    m.ext_write32(base + 32'(32 * bundle + 4 * slot), word);
  endfunction

  function automatic void write_task_images();
    write_image(32'h4000_1000, 0, 1, enc_movi(1, 7));
    write_image(32'h4000_1000, 1, 4, enc_ldw(2, 0, 'h80));
    write_image(32'h4000_1000, 1, 1, enc_mfsr(3, SR_TASK_ID));
    write_image(32'h4000_1000, 1, 2, enc_mfsr(4, SR_CORE_ID));
    write_image(32'h4000_1000, 2, 0, enc_halt());
    write_image(32'h4000_1000, 2, 6, 32'hFFFF_FFFF);
    write_image(32'h4000_1000, 2, 7, 32'hFFFF_FFFF);
    write_image(32'h4000_3000, 0, 0, enc_movi(5, 'h80));
    write_image(32'h4000_3000, 0, 1, enc_movi(6, 0));
    write_image(32'h4000_3000, 1, 1, enc_movhi(6, 'h1800));
    write_image(32'h4000_3000, 2, 1, enc_add(7, 6, 5));
    write_image(32'h4000_3000, 3, 4, enc_ldw(8, 7, 0));
    write_image(32'h4000_3000, 3, 1, enc_mfsr(3, SR_TASK_ID));
    write_image(32'h4000_3000, 4, 0, enc_halt());
    for (int index = 0; index < 8; index++) m.ext_write32(32'h4000_2000 + 32'(4 * index), 32'hD000_0000 + 32'(index));
  endfunction

  function automatic void test_boot();
    bit [31:0] table_base;
    table_base = 32'h4000_0000;

    fresh(4, 6, 64, '0);
    write_task_images();
    m.ext_write32(table_base, 2);
    m.ext_write32(table_base + 16 + 0, 32'h4000_1000);
    m.ext_write32(table_base + 16 + 4, 3);
    m.ext_write32(table_base + 16 + 8, 32'h4000_2000);
    m.ext_write32(table_base + 16 + 12, 32);
    m.ext_write32(table_base + 16 + 16, 'h80);
    m.ext_write32(table_base + 16 + 20, 1);
    m.ext_write32(table_base + 16 + 24, 'hF);
    m.ext_write32(table_base + 48 + 0, 32'h4000_3000);
    m.ext_write32(table_base + 48 + 4, 5);
    m.ext_write32(table_base + 48 + 20, 0);
    m.ext_write32(table_base + 48 + 24, 1);
    m.boot_from_table(table_base);
    check("boot done", m.boot_done, 1);
    check("boot error", m.boot_error, 0);
    check("boot runs both tasks", m.run(100), 2 + 5);
    check_writes(0, 1, 0);
    check_reg(0, 2, 32'hD000_0000);
    check_reg(0, 3, 0);
    check_reg(0, 4, 0);
    check_reg(1, 3, 1);
    check("data image word 7", m.dtcm_read32(0, 'h9C), 32'hD000_0007);
    check("image slots above the last unit", m.ptcm_read(0, 2) >> 192 == 0, 1);
    check("image bundle 2 slot 0", bundle_get(m.ptcm_read(0, 2), 0), enc_halt());
    check("task 0 ended", m.task_ended[0], 1);
    check("task 1 ended", m.task_ended[1], 1);
    check("core 2 idle", m.running[2], 0);
    check("core 2 left halted", m.halted[2], 1);
    check("core 2 has no task", m.core_task[2], -1);
    check("num tasks register", m.reg_read32('h1C), 2);
    check("task 1 entry word", m.reg_read32('h100 + 32 + 4), 5);

    fresh(4, 6, 64, '0);
    write_task_images();
    m.set_task(0, 32'h4000_1000, 3, 32'h4000_2000, 32, 'h80, 1, 'hF);
    m.set_task(1, 32'h4000_3000, 5, 0, 0, 0, 0, 1);
    m.set_remap(0, 1);
    m.set_remap(1, 0);
    m.boot_from_registers(2);
    void'(m.run(100));
    check_reg(1, 2, 32'hD000_0000);
    check_reg(1, 3, 0);
    check_reg(1, 4, 1);
    check_reg(0, 3, 1);
    check_reg(0, 8, 32'hD000_0000);
    check("remap register 0", m.reg_read32('h200), 1);
    check("task 0 on core 1", m.task_core[0], 1);
    check("both tasks ended", m.task_ended[0] & m.task_ended[1], 1);

    fresh(4, 6, 64, '0);
    write_task_images();
    m.ext_error_addr(32'h4000_3030, 3);
    m.set_task(0, 32'h4000_1000, 3, 32'h4000_2000, 32, 'h80, 1, 'hF);
    m.set_task(1, 32'h4000_3000, 5, 0, 0, 0, 0, 1);
    m.boot_from_registers(2);
    check("failed load reported", m.boot_error, 1);
    check("failed task not released", m.running[1], 0);
    check("failed task core halted", m.halted[1], 1);
    check("bundle before the failing beat loaded", bundle_get(m.ptcm_read(1, 0), 0), enc_movi(5, 'h80));
    check("bundle of the failing beat not loaded", m.ptcm_read(1, 1) == 0, 1);
    void'(m.run(100));
    check("failed task never ends", m.task_ended[1], 0);
    check("good task ends", m.task_ended[0], 1);

    fresh(1, 4, 32, '0);
    m.ext_write32(32'h4000_0000, 1);
    m.ext_write32(32'h4000_0010, 32'h4000_1000);
    m.ext_write32(32'h4000_0014, 2);
    write_image(32'h4000_1000, 0, 3, enc_movi(1, 5));
    write_image(32'h4000_1000, 0, 5, 32'hFFFF_FFFF);
    write_image(32'h4000_1000, 1, 0, enc_halt());
    m.boot_from_table(32'h4000_0000);
    void'(m.run(10));
    check_reg(0, 1, 5);
    check("four-unit image upper half dropped", m.ptcm_read(0, 0) >> 128 == 0, 1);
    check("config of a small build", m.reg_read32('h4), 32'h0010_2041);
  endfunction

  // task index: the lowest task below NUM_TASKS whose remap entry names the core, else 0
  function automatic void test_task_index();
    int remap[4];
    fresh(4, 6, 64, '0);
    check("no task", m.task_of_core(3), 0);
    m.reg_write32('h1C, 4);
    check("identity", m.task_of_core(3), 3);
    remap = '{1, 1, 3, 3};
    foreach (remap[task_index]) m.reg_write32('h200 + 4 * task_index, remap[task_index]);
    check("core named by no entry", m.task_of_core(0), 0);
    check("core named twice, lower task", m.task_of_core(1), 0);
    check("core named twice, higher tasks", m.task_of_core(3), 2);
    remap = '{3, 2, 1, 0};
    foreach (remap[task_index]) m.reg_write32('h200 + 4 * task_index, remap[task_index]);
    m.reg_write32('h1C, 2);
    check("entry below NUM_TASKS", m.task_of_core(2), 1);
    check("entry at NUM_TASKS", m.task_of_core(1), 0);
    put(0, 1, enc_mfsr(5, SR_TASK_ID));
    put(1, 0, enc_halt());
    void'(start(3, 10));
    check_reg(3, 5, 0);
  endfunction

  // round robin
  function automatic void test_cores();
    fresh(2, 6, 64, '0);
    mark(0, 3);
    put(3, 0, enc_halt());
    m.load_program(0, prog);
    prog.delete();
    mark(0, 5);
    put(5, 0, enc_halt());
    m.load_program(1, prog);
    m.start_core(0, 0);
    m.start_core(1, 0);
    check("partial run", m.run(5), 5);
    check("core 0 share", m.bundles_executed[0], 3);
    check("core 1 share", m.bundles_executed[1], 2);
    check("rest of the run", m.run(100), 5);
    check("core 0 total", m.bundles_executed[0], 4);
    check("core 1 total", m.bundles_executed[1], 6);
    check("nothing left to run", m.run(100), 0);
  endfunction

  initial begin
    passed = 0;
    failed = 0;
    test_alu();
    test_shift();
    test_mac();
    test_memory();
    test_bundle();
    test_branch();
    test_loop();
    test_exception();
    test_illegal();
    test_boot();
    test_task_index();
    test_cores();
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "model self-test failed");
    $finish;
  end

endmodule
