`include "pg_defs.vh"

package pg_isa_pkg;

  typedef logic [31:0] slot_t;
  typedef logic [255:0] bundle_t;

  localparam int MAX_UNITS = int'(`PG_MAX_UNITS);
  localparam int MAX_CORES = int'(`PG_MAX_CORES);
  localparam int MAX_REGS = 64;
  localparam int NUM_PREDS = int'(`PG_NUM_PREDS);
  localparam int NUM_ACC = int'(`PG_NUM_ACC);
  localparam int PTCM_DEPTH = int'(`PG_PTCM_DEPTH);
  localparam int BUNDLE_STRIDE = int'(`PG_BUNDLE_STRIDE);
  localparam int DTCM_BYTES = int'(`PG_DTCM_BYTES);

  // classes
  localparam int CLASS_NOP = int'(`PG_CLASS_NOP);
  localparam int CLASS_ALU = int'(`PG_CLASS_ALU);
  localparam int CLASS_SHIFT = int'(`PG_CLASS_SHIFT);
  localparam int CLASS_MAC = int'(`PG_CLASS_MAC);
  localparam int CLASS_MEM = int'(`PG_CLASS_MEM);
  localparam int CLASS_CTRL = int'(`PG_CLASS_CTRL);

  // alu
  localparam int ALU_RR = int'(`PG_ALU_RR);
  localparam int ALU_ADDI = int'(`PG_ALU_ADDI);
  localparam int ALU_MOVI = int'(`PG_ALU_MOVI);
  localparam int ALU_MOVHI = int'(`PG_ALU_MOVHI);
  localparam int ALU_CMP = int'(`PG_ALU_CMP);
  localparam int ALU_CMPI = int'(`PG_ALU_CMPI);
  localparam int ALU_ANDI = int'(`PG_ALU_ANDI);
  localparam int ALU_ORI = int'(`PG_ALU_ORI);

  localparam int FN_ADD = int'(`PG_FN_ADD);
  localparam int FN_SUB = int'(`PG_FN_SUB);
  localparam int FN_AND = int'(`PG_FN_AND);
  localparam int FN_OR = int'(`PG_FN_OR);
  localparam int FN_XOR = int'(`PG_FN_XOR);
  localparam int FN_ANDN = int'(`PG_FN_ANDN);
  localparam int FN_MIN = int'(`PG_FN_MIN);
  localparam int FN_MAX = int'(`PG_FN_MAX);
  localparam int FN_MINU = int'(`PG_FN_MINU);
  localparam int FN_MAXU = int'(`PG_FN_MAXU);
  localparam int FN_MOV = int'(`PG_FN_MOV);
  localparam int FN_MFSR = int'(`PG_FN_MFSR);

  localparam int COND_EQ = int'(`PG_COND_EQ);
  localparam int COND_NE = int'(`PG_COND_NE);
  localparam int COND_LT = int'(`PG_COND_LT);
  localparam int COND_GE = int'(`PG_COND_GE);
  localparam int COND_LTU = int'(`PG_COND_LTU);
  localparam int COND_GEU = int'(`PG_COND_GEU);

  localparam int SR_CORE_ID = int'(`PG_SR_CORE_ID);
  localparam int SR_TASK_ID = int'(`PG_SR_TASK_ID);
  localparam int SR_EPC = int'(`PG_SR_EPC);
  localparam int SR_CAUSE = int'(`PG_SR_CAUSE);
  localparam int SR_CYCLE = int'(`PG_SR_CYCLE);

  // shifter
  localparam int SHIFT_RR = int'(`PG_SHIFT_RR);
  localparam int SHIFT_RI = int'(`PG_SHIFT_RI);
  localparam int SHIFT_SAT = int'(`PG_SHIFT_SAT);
  localparam int SFN_SHL = int'(`PG_SFN_SHL);
  localparam int SFN_SHR = int'(`PG_SFN_SHR);
  localparam int SFN_SRA = int'(`PG_SFN_SRA);
  localparam int SFN_ROR = int'(`PG_SFN_ROR);
  localparam int SFN_SSHL = int'(`PG_SFN_SSHL);

  // mac
  localparam int MAC_MUL = int'(`PG_MAC_MUL);
  localparam int MAC_MAC = int'(`PG_MAC_MAC);
  localparam int MAC_MSU = int'(`PG_MAC_MSU);
  localparam int MAC_MACZ = int'(`PG_MAC_MACZ);
  localparam int MAC_ACCRD = int'(`PG_MAC_ACCRD);
  localparam int MAC_ACCWR = int'(`PG_MAC_ACCWR);

  // The fn3 argument of the multiply encoders is an OR of these masks.
  localparam int MFN_HI_A = 1 << `PG_MFN_HI_A;
  localparam int MFN_HI_B = 1 << `PG_MFN_HI_B;
  localparam int MFN_UNSIGNED = 1 << `PG_MFN_UNSIGNED;
  localparam int MFN_ROUND = 1 << `PG_MFN_ROUND;
  localparam int MFN_SAT = 1 << `PG_MFN_SAT;

  // memory
  localparam int MEM_LDW = int'(`PG_MEM_LDW);
  localparam int MEM_LDH = int'(`PG_MEM_LDH);
  localparam int MEM_LDHU = int'(`PG_MEM_LDHU);
  localparam int MEM_LDB = int'(`PG_MEM_LDB);
  localparam int MEM_LDBU = int'(`PG_MEM_LDBU);
  localparam int MEM_STW = int'(`PG_MEM_STW);
  localparam int MEM_STH = int'(`PG_MEM_STH);
  localparam int MEM_STB = int'(`PG_MEM_STB);

  // control
  localparam int CTRL_BR = int'(`PG_CTRL_BR);
  localparam int CTRL_CALL = int'(`PG_CTRL_CALL);
  localparam int CTRL_JR = int'(`PG_CTRL_JR);
  localparam int CTRL_LOOP = int'(`PG_CTRL_LOOP);
  localparam int CTRL_LOOPR = int'(`PG_CTRL_LOOPR);
  localparam int CTRL_RETI = int'(`PG_CTRL_RETI);
  localparam int CTRL_HALT = int'(`PG_CTRL_HALT);

  // operator mix bits
  localparam int OPS_ALU = int'(`PG_OPS_ALU);
  localparam int OPS_SHIFT = int'(`PG_OPS_SHIFT);
  localparam int OPS_MAC = int'(`PG_OPS_MAC);

  localparam int CAUSE_NONE = int'(`PG_CAUSE_NONE);
  localparam int CAUSE_ILLEGAL = int'(`PG_CAUSE_ILLEGAL);
  localparam int CAUSE_UNREPAIR = int'(`PG_CAUSE_UNREPAIR);

  // field decoders
  function automatic int f_class(slot_t s);
    return int'(s[31:29]);
  endfunction

  function automatic int f_op(slot_t s);
    return int'(s[28:26]);
  endfunction

  function automatic bit f_sense(slot_t s);
    return s[25];
  endfunction

  function automatic int f_pred(slot_t s);
    return int'(s[24:22]);
  endfunction

  function automatic int f_rd(slot_t s);
    return int'(s[21:16]);
  endfunction

  function automatic int f_ra(slot_t s);
    return int'(s[15:10]);
  endfunction

  function automatic int f_rb(slot_t s);
    return int'(s[9:4]);
  endfunction

  function automatic int f_fn(slot_t s);
    return int'(s[3:0]);
  endfunction

  function automatic logic [31:0] f_imm10(slot_t s);
    return {{22{s[9]}}, s[9:0]};
  endfunction

  function automatic logic [31:0] f_imm16(slot_t s);
    return {{16{s[15]}}, s[15:0]};
  endfunction

  function automatic int f_shamt(slot_t s);
    return int'(s[8:4]);
  endfunction

  function automatic int f_cond(slot_t s);
    return int'(s[21:19]);
  endfunction

  function automatic int f_pd(slot_t s);
    return int'(s[18:16]);
  endfunction

  function automatic int f_acc(slot_t s);
    return int'(s[17:16]);
  endfunction

  function automatic int f_acc_src(slot_t s);
    return int'(s[11:10]);
  endfunction

  function automatic int f_loop_level(slot_t s);
    return int'(s[21]);
  endfunction

  function automatic int f_loop_count(slot_t s);
    return int'(s[20:10]);
  endfunction

  function automatic int f_loop_end(slot_t s);
    return int'(s[9:0]);
  endfunction

  // raw encoders
  function automatic slot_t enc_raw(int cls, int op, int rd, int ra, int rb, int fn);
    slot_t s;
    s = '0;
    s[31:29] = cls[2:0];
    s[28:26] = op[2:0];
    s[21:16] = rd[5:0];
    s[15:10] = ra[5:0];
    s[9:4] = rb[5:0];
    s[3:0] = fn[3:0];
    return s;
  endfunction

  function automatic slot_t enc_imm10(int cls, int op, int rd, int ra, int imm10);
    slot_t s;
    s = enc_raw(cls, op, rd, ra, 0, 0);
    s[9:0] = imm10[9:0];
    return s;
  endfunction

  function automatic slot_t enc_imm16(int cls, int op, int rd, int imm16);
    slot_t s;
    s = enc_raw(cls, op, rd, 0, 0, 0);
    s[15:0] = imm16[15:0];
    return s;
  endfunction

  function automatic slot_t enc_shamt(int cls, int op, int rd, int ra, int shamt, int fn);
    slot_t s;
    s = enc_raw(cls, op, rd, ra, 0, fn);
    s[8:4] = shamt[4:0];
    return s;
  endfunction

  function automatic slot_t with_pred(slot_t s, int p, bit sense);
    slot_t r;
    r = s;
    r[25] = sense;
    r[24:22] = p[2:0];
    return r;
  endfunction

  // alu
  function automatic slot_t enc_nop();
    return '0;
  endfunction

  function automatic slot_t enc_alu_rr(int fn, int rd, int ra, int rb);
    return enc_raw(CLASS_ALU, ALU_RR, rd, ra, rb, fn);
  endfunction

  function automatic slot_t enc_add(int rd, int ra, int rb);
    return enc_alu_rr(FN_ADD, rd, ra, rb);
  endfunction

  function automatic slot_t enc_sub(int rd, int ra, int rb);
    return enc_alu_rr(FN_SUB, rd, ra, rb);
  endfunction

  function automatic slot_t enc_and_(int rd, int ra, int rb);
    return enc_alu_rr(FN_AND, rd, ra, rb);
  endfunction

  function automatic slot_t enc_or_(int rd, int ra, int rb);
    return enc_alu_rr(FN_OR, rd, ra, rb);
  endfunction

  function automatic slot_t enc_xor_(int rd, int ra, int rb);
    return enc_alu_rr(FN_XOR, rd, ra, rb);
  endfunction

  function automatic slot_t enc_andn(int rd, int ra, int rb);
    return enc_alu_rr(FN_ANDN, rd, ra, rb);
  endfunction

  function automatic slot_t enc_min(int rd, int ra, int rb);
    return enc_alu_rr(FN_MIN, rd, ra, rb);
  endfunction

  function automatic slot_t enc_max(int rd, int ra, int rb);
    return enc_alu_rr(FN_MAX, rd, ra, rb);
  endfunction

  function automatic slot_t enc_minu(int rd, int ra, int rb);
    return enc_alu_rr(FN_MINU, rd, ra, rb);
  endfunction

  function automatic slot_t enc_maxu(int rd, int ra, int rb);
    return enc_alu_rr(FN_MAXU, rd, ra, rb);
  endfunction

  function automatic slot_t enc_mov(int rd, int ra);
    return enc_alu_rr(FN_MOV, rd, ra, 0);
  endfunction

  function automatic slot_t enc_mfsr(int rd, int sr);
    return enc_alu_rr(FN_MFSR, rd, sr, 0);
  endfunction

  function automatic slot_t enc_addi(int rd, int ra, int imm10);
    return enc_imm10(CLASS_ALU, ALU_ADDI, rd, ra, imm10);
  endfunction

  function automatic slot_t enc_andi(int rd, int ra, int imm10);
    return enc_imm10(CLASS_ALU, ALU_ANDI, rd, ra, imm10);
  endfunction

  function automatic slot_t enc_ori(int rd, int ra, int imm10);
    return enc_imm10(CLASS_ALU, ALU_ORI, rd, ra, imm10);
  endfunction

  function automatic slot_t enc_movi(int rd, int imm16);
    return enc_imm16(CLASS_ALU, ALU_MOVI, rd, imm16);
  endfunction

  function automatic slot_t enc_movhi(int rd, int imm16);
    return enc_imm16(CLASS_ALU, ALU_MOVHI, rd, imm16);
  endfunction

  function automatic slot_t enc_cmp(int cond, int pd, int ra, int rb);
    return enc_raw(CLASS_ALU, ALU_CMP, (cond % 8) * 8 + (pd % 8), ra, rb, 0);
  endfunction

  function automatic slot_t enc_cmpi(int cond, int pd, int ra, int imm10);
    return enc_imm10(CLASS_ALU, ALU_CMPI, (cond % 8) * 8 + (pd % 8), ra, imm10);
  endfunction

  // shifter
  function automatic slot_t enc_shl(int rd, int ra, int rb);
    return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, ra, rb, SFN_SHL);
  endfunction

  function automatic slot_t enc_shr(int rd, int ra, int rb);
    return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, ra, rb, SFN_SHR);
  endfunction

  function automatic slot_t enc_sra(int rd, int ra, int rb);
    return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, ra, rb, SFN_SRA);
  endfunction

  function automatic slot_t enc_ror(int rd, int ra, int rb);
    return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, ra, rb, SFN_ROR);
  endfunction

  function automatic slot_t enc_sshl(int rd, int ra, int rb);
    return enc_raw(CLASS_SHIFT, SHIFT_RR, rd, ra, rb, SFN_SSHL);
  endfunction

  function automatic slot_t enc_shli(int rd, int ra, int amount);
    return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, ra, amount, SFN_SHL);
  endfunction

  function automatic slot_t enc_shri(int rd, int ra, int amount);
    return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, ra, amount, SFN_SHR);
  endfunction

  function automatic slot_t enc_srai(int rd, int ra, int amount);
    return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, ra, amount, SFN_SRA);
  endfunction

  function automatic slot_t enc_rori(int rd, int ra, int amount);
    return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, ra, amount, SFN_ROR);
  endfunction

  function automatic slot_t enc_sshli(int rd, int ra, int amount);
    return enc_shamt(CLASS_SHIFT, SHIFT_RI, rd, ra, amount, SFN_SSHL);
  endfunction

  function automatic slot_t enc_sat(int rd, int ra, int bits_minus_one);
    return enc_shamt(CLASS_SHIFT, SHIFT_SAT, rd, ra, bits_minus_one, 0);
  endfunction

  // multiply-accumulate
  function automatic slot_t enc_mul(int rd, int ra, int rb, int fn3);
    return enc_raw(CLASS_MAC, MAC_MUL, rd, ra, rb, fn3 % 8);
  endfunction

  function automatic slot_t enc_mac(int acc, int ra, int rb, int fn3);
    return enc_raw(CLASS_MAC, MAC_MAC, acc % 4, ra, rb, fn3 % 8);
  endfunction

  function automatic slot_t enc_msu(int acc, int ra, int rb, int fn3);
    return enc_raw(CLASS_MAC, MAC_MSU, acc % 4, ra, rb, fn3 % 8);
  endfunction

  function automatic slot_t enc_macz(int acc, int ra, int rb, int fn3);
    return enc_raw(CLASS_MAC, MAC_MACZ, acc % 4, ra, rb, fn3 % 8);
  endfunction

  function automatic slot_t enc_accrd(int rd, int acc, int shamt, bit round, bit sat);
    return enc_shamt(CLASS_MAC, MAC_ACCRD, rd, acc % 4, shamt, (sat ? 2 : 0) + (round ? 1 : 0));
  endfunction

  function automatic slot_t enc_accwr(int acc, int ra);
    return enc_raw(CLASS_MAC, MAC_ACCWR, acc % 4, ra, 0, 0);
  endfunction

  // memory
  function automatic slot_t enc_ldw(int rd, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_LDW, rd, ra, off10);
  endfunction

  function automatic slot_t enc_ldh(int rd, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_LDH, rd, ra, off10);
  endfunction

  function automatic slot_t enc_ldhu(int rd, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_LDHU, rd, ra, off10);
  endfunction

  function automatic slot_t enc_ldb(int rd, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_LDB, rd, ra, off10);
  endfunction

  function automatic slot_t enc_ldbu(int rd, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_LDBU, rd, ra, off10);
  endfunction

  function automatic slot_t enc_stw(int rs, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_STW, rs, ra, off10);
  endfunction

  function automatic slot_t enc_sth(int rs, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_STH, rs, ra, off10);
  endfunction

  function automatic slot_t enc_stb(int rs, int ra, int off10);
    return enc_imm10(CLASS_MEM, MEM_STB, rs, ra, off10);
  endfunction

  // control
  function automatic slot_t enc_br(int off16);
    return enc_imm16(CLASS_CTRL, CTRL_BR, 0, off16);
  endfunction

  function automatic slot_t enc_call(int rd, int off16);
    return enc_imm16(CLASS_CTRL, CTRL_CALL, rd, off16);
  endfunction

  function automatic slot_t enc_jr(int ra);
    return enc_raw(CLASS_CTRL, CTRL_JR, 0, ra, 0, 0);
  endfunction

  function automatic slot_t enc_loop(int level, int count11, int end10);
    slot_t s;
    s = enc_raw(CLASS_CTRL, CTRL_LOOP, 0, 0, 0, 0);
    s[21] = level[0];
    s[20:10] = count11[10:0];
    s[9:0] = end10[9:0];
    return s;
  endfunction

  function automatic slot_t enc_loopr(int level, int ra, int end10);
    slot_t s;
    s = enc_raw(CLASS_CTRL, CTRL_LOOPR, 0, ra, 0, 0);
    s[21] = level[0];
    s[9:0] = end10[9:0];
    return s;
  endfunction

  function automatic slot_t enc_reti();
    return enc_raw(CLASS_CTRL, CTRL_RETI, 0, 0, 0, 0);
  endfunction

  function automatic slot_t enc_halt();
    return enc_raw(CLASS_CTRL, CTRL_HALT, 0, 0, 0, 0);
  endfunction

  // bundles
  function automatic bundle_t bundle_nop();
    return '0;
  endfunction

  function automatic bundle_t bundle_set(bundle_t b, int slot, slot_t s);
    bundle_t r;
    r = b;
    r[32*slot+:32] = s;
    return r;
  endfunction

  function automatic slot_t bundle_get(bundle_t b, int slot);
    return b[32*slot+:32];
  endfunction

  // disassembly for messages
  function automatic string disasm(slot_t s);
    string text;
    string guard;
    int cls;
    int op;
    int fn;
    string alu_names[12];
    string shift_names[5];
    string cond_names[6];
    string mac_names[6];
    string mem_names[8];
    alu_names = '{"add", "sub", "and", "or", "xor", "andn", "min", "max", "minu", "maxu", "mov", "mfsr"};
    shift_names = '{"shl", "shr", "sra", "ror", "sshl"};
    cond_names = '{"eq", "ne", "lt", "ge", "ltu", "geu"};
    mac_names = '{"mul", "mac", "msu", "macz", "accrd", "accwr"};
    mem_names = '{"ldw", "ldh", "ldhu", "ldb", "ldbu", "stw", "sth", "stb"};
    cls = f_class(s);
    op = f_op(s);
    fn = f_fn(s);
    guard = "";
    if (cls != CLASS_NOP && (f_pred(s) != 0 || f_sense(s)))
      guard = $sformatf("(%sp%0d) ", f_sense(s) ? "!" : "", f_pred(s));
    case (cls)
      CLASS_NOP: text = "nop";
      CLASS_ALU: begin
        case (op)
          ALU_RR:
            if (fn < 12) text = $sformatf("%s r%0d, r%0d, r%0d", alu_names[fn], f_rd(s), f_ra(s), f_rb(s));
            else text = $sformatf("alu.fn%0d", fn);
          ALU_ADDI: text = $sformatf("addi r%0d, r%0d, %0d", f_rd(s), f_ra(s), $signed(f_imm10(s)));
          ALU_MOVI: text = $sformatf("movi r%0d, %0d", f_rd(s), $signed(f_imm16(s)));
          ALU_MOVHI: text = $sformatf("movhi r%0d, 0x%04h", f_rd(s), s[15:0]);
          ALU_CMP:
            if (f_cond(s) < 6) text = $sformatf("cmp.%s p%0d, r%0d, r%0d", cond_names[f_cond(s)], f_pd(s), f_ra(s), f_rb(s));
            else text = $sformatf("cmp.c%0d", f_cond(s));
          ALU_CMPI:
            if (f_cond(s) < 6) text = $sformatf("cmpi.%s p%0d, r%0d, %0d", cond_names[f_cond(s)], f_pd(s), f_ra(s), $signed(f_imm10(s)));
            else text = $sformatf("cmpi.c%0d", f_cond(s));
          ALU_ANDI: text = $sformatf("andi r%0d, r%0d, %0d", f_rd(s), f_ra(s), $signed(f_imm10(s)));
          default: text = $sformatf("ori r%0d, r%0d, %0d", f_rd(s), f_ra(s), $signed(f_imm10(s)));
        endcase
      end
      CLASS_SHIFT: begin
        if (op == SHIFT_SAT) text = $sformatf("sat r%0d, r%0d, %0d", f_rd(s), f_ra(s), f_shamt(s));
        else if (op > SHIFT_SAT || fn > SFN_SSHL) text = $sformatf("shift.op%0d.fn%0d", op, fn);
        else if (op == SHIFT_RR) text = $sformatf("%s r%0d, r%0d, r%0d", shift_names[fn], f_rd(s), f_ra(s), f_rb(s));
        else text = $sformatf("%si r%0d, r%0d, %0d", shift_names[fn], f_rd(s), f_ra(s), f_shamt(s));
      end
      CLASS_MAC: begin
        if (op > MAC_ACCWR) text = $sformatf("mac.op%0d", op);
        else if (op == MAC_MUL) text = $sformatf("mul.%0d r%0d, r%0d, r%0d", fn % 8, f_rd(s), f_ra(s), f_rb(s));
        else if (op == MAC_ACCRD) text = $sformatf("accrd.%0d r%0d, a%0d, %0d", fn % 4, f_rd(s), f_acc_src(s), f_shamt(s));
        else if (op == MAC_ACCWR) text = $sformatf("accwr a%0d, r%0d", f_acc(s), f_ra(s));
        else text = $sformatf("%s.%0d a%0d, r%0d, r%0d", mac_names[op], fn % 8, f_acc(s), f_ra(s), f_rb(s));
      end
      CLASS_MEM: text = $sformatf("%s r%0d, %0d(r%0d)", mem_names[op], f_rd(s), $signed(f_imm10(s)), f_ra(s));
      CLASS_CTRL: begin
        case (op)
          CTRL_BR: text = $sformatf("br %0d", $signed(f_imm16(s)));
          CTRL_CALL: text = $sformatf("call r%0d, %0d", f_rd(s), $signed(f_imm16(s)));
          CTRL_JR: text = $sformatf("jr r%0d", f_ra(s));
          CTRL_LOOP: text = $sformatf("loop %0d, %0d, %0d", f_loop_level(s), f_loop_count(s), f_loop_end(s));
          CTRL_LOOPR: text = $sformatf("loopr %0d, r%0d, %0d", f_loop_level(s), f_ra(s), f_loop_end(s));
          CTRL_RETI: text = "reti";
          CTRL_HALT: text = "halt";
          default: text = "ctrl.op7";
        endcase
      end
      default: text = $sformatf("class%0d", cls);
    endcase
    return {guard, text};
  endfunction

  function automatic string disasm_bundle(bundle_t b, int num_units);
    string text;
    text = "";
    for (int slot = 0; slot < num_units; slot++) begin
      if (slot != 0) text = {text, " | "};
      text = {text, disasm(b[32*slot+:32])};
    end
    return text;
  endfunction

endpackage
