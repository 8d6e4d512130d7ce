// Generator of the self-test signature table and pattern listing, from the reference model's
// operator functions. +OUT=FILE writes the Verilog table, +PATTERNS=FILE lists every operator
// pattern as session, index, op, fn, select (condition or shift amount), operand a, operand b,
// immediate, test accumulator load, test accumulator before the pattern and MISR input.
module selftest_signatures;

  import pg_isa_pkg::*;
  import pg_model_pkg::*;

  localparam int Sessions = `PG_SESSIONS_MAX;
  localparam int CornerPatterns = `PG_CORNER_PATTERNS;
  localparam int WalkPatterns = `PG_WALK_PATTERNS;
  localparam int RandomPatterns = `PG_RANDOM_PATTERNS;
  localparam int OperatorPatterns = CornerPatterns + WalkPatterns + RandomPatterns;
  localparam int PortPatterns = `PG_PORT_PATTERNS;

  localparam bit [31:0] CornerV[8] = '{
      32'h0000_0000,
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h8000_0000,
      32'h0000_0001,
      32'h5555_AAAA,
      32'h7FFF_8000,
      32'h8000_7FFF
  };

  localparam bit [39:0] CornerW[8] = '{
      40'h00_0000_0000,
      40'hFF_FFFF_FFFF,
      40'h7F_FFFF_FFFF,
      40'h80_0000_0000,
      40'h00_7FFF_FFFF,
      40'hFF_8000_0000,
      40'h00_8000_0000,
      40'h55_AAAA_5555
  };

  bit [31:0] lfsr;
  bit [39:0] misr;
  bit [39:0] signature[Sessions];
  int patterns_file;

  function automatic bit [31:0] lfsr_step(bit [31:0] s);
    return (s << 1) ^ (s[31] ? `PG_LFSR_TAPS : 32'd0);
  endfunction

  function automatic bit [31:0] signed_right(bit [31:0] value, bit [4:0] amount);
    return $unsigned($signed(value) >>> amount);
  endfunction

  function automatic bit [39:0] misr_step(bit [39:0] m, bit [39:0] in);
    return (m << 1) ^ (m[39] ? `PG_MISR_TAPS : 40'd0) ^ in;
  endfunction

  function automatic bit [31:0] draw();
    lfsr = lfsr_step(lfsr);
    return lfsr;
  endfunction

  // saturation flags, which the model functions do not return
  function automatic bit sshl_saturates(bit [31:0] a, int amount);
    longint wide;
    wide = longint'($signed(a)) <<< amount;
    return (wide > longint'(32'sh7FFF_FFFF)) || (wide < -longint'(64'sh8000_0000));
  endfunction

  function automatic bit sat_clamps(bit [31:0] a, int bits_minus_one);
    longint value;
    if (bits_minus_one >= 31) return 1'b0;
    value = longint'($signed(a));
    return (value > (longint'(1) << bits_minus_one) - 1) || (value < -(longint'(1) << bits_minus_one));
  endfunction

  function automatic bit readout_clamps(bit [39:0] acc, int shamt, int fn);
    bit [39:0] value;
    bit signed [39:0] shifted;
    if (!fn[1]) return 1'b0;
    value = acc;
    if (fn[0] && shamt != 0) value = value + (40'd1 << (shamt - 1));
    shifted = $signed(value) >>> shamt;
    return (shifted > 40'sh00_7FFF_FFFF) || (shifted < -40'sh00_8000_0000);
  endfunction

  // one listed operator pattern: netlist inputs as applied, test accumulator before, MISR input
  typedef struct {
    int op;
    int fn;
    int select;
    bit [31:0] a;
    bit [31:0] b;
    bit [31:0] imm;
  } applied_t;

  function automatic bit [39:0] alu_pattern(bit [31:0] a, bit [31:0] b, bit [31:0] z, bit walk,
                                            output applied_t applied);
    int op;
    int fn;
    int cond;
    bit [31:0] second;
    bit [31:0] r;
    op = int'(z[2:0]);
    if (walk) op = z[0] ? ALU_CMPI : ALU_CMP;
    fn = int'(z[6:3]);
    if (fn > FN_MOV) fn = fn - 5;
    cond = int'(z[9:7]);
    if (cond >= 6) cond = cond - 2;
    applied = '{op, fn, 0, a, b, ~b};
    if (op != ALU_RR && op != ALU_CMP) applied = '{op, fn, 0, a, ~b, b};
    if (op == ALU_CMP || op == ALU_CMPI) applied.select = cond;
    second = b;
    case (op)
      ALU_RR: r = alu_rr(fn, a, second);
      ALU_ADDI: r = alu_rr(FN_ADD, a, second);
      ALU_MOVI: r = second;
      ALU_MOVHI: r = {second[15:0], a[15:0]};
      ALU_CMP, ALU_CMPI: r = 32'(compare(cond, a, second));
      ALU_ANDI: r = alu_rr(FN_AND, a, second);
      default: r = alu_rr(FN_OR, a, second);
    endcase
    return {8'h00, r};
  endfunction

  function automatic bit [39:0] shift_pattern(bit [31:0] a, bit [31:0] b, bit [31:0] z,
                                              output applied_t applied);
    int amount;
    int fn;
    amount = int'(b[4:0]);
    fn = int'(z[2:0]);
    if (fn > SFN_SSHL) begin
      applied = '{SHIFT_SAT, 0, amount, a, 32'(~b[4:0]), 0};
      return {sat_clamps(a, amount), 7'd0, saturate(a, amount)};
    end
    if (z[3]) applied = '{SHIFT_RI, fn, amount, a, 32'(~b[4:0]), 0};
    else applied = '{SHIFT_RR, fn, int'(~b[4:0]), a, 32'(b[4:0]), 0};
    return {fn == SFN_SSHL && sshl_saturates(a, amount), 7'd0, shift(fn, a, amount)};
  endfunction

  function automatic bit [39:0] mac_pattern(bit [31:0] a, bit [31:0] b, bit [31:0] z,
                                            inout bit [39:0] t, output applied_t applied);
    bit [39:0] p;
    bit [31:0] r;
    bit f;
    int op;
    int fn;
    int shamt;
    fn = int'(z[2:0]);
    shamt = int'(z[10:6]);
    op = int'(z[5:3]);
    if (op >= 6) op = MAC_MAC;
    applied = '{op, fn, (op == MAC_ACCRD) ? shamt : 0, a, b, 0};
    p = product(fn, a, b);
    r = p[31:0];
    f = 1'b0;
    case (op)
      MAC_MUL:  ;
      MAC_MAC:  t = t + p;
      MAC_MSU:  t = t - p;
      MAC_MACZ: t = p;
      MAC_ACCRD: begin
        r = acc_readout(t, shamt, fn);
        f = readout_clamps(t, shamt, fn);
      end
      default: begin
        t = {{8{a[31]}}, a};
        r = 32'd0;
      end
    endcase
    return t ^ {8'h00, r} ^ {f, 39'd0};
  endfunction

  function automatic void operator_session(int session);
    bit [31:0] x;
    bit [31:0] y;
    bit [31:0] z;
    bit [31:0] a;
    bit [31:0] b;
    bit [39:0] t;
    bit [39:0] t_before;
    bit [39:0] in;
    applied_t applied;
    t = '0;
    for (int j = 0; j < OperatorPatterns; j++) begin
      x = draw();
      y = draw();
      z = draw();
      if (j < CornerPatterns) begin
        a = CornerV[j%8];
        b = CornerV[(j>>3)%8];
        if (session == `PG_SESSION_MAC) t = CornerW[z[15:13]];
      end else if (j < CornerPatterns + WalkPatterns && session == `PG_SESSION_ALU) begin
        a = x;
        b = x ^ (32'd1 << j[4:0]);
      end else if (j < CornerPatterns + WalkPatterns && session == `PG_SESSION_SHIFT) begin
        a = signed_right(x, (z[2:0] > 3'd4) ? ~y[4:0] : y[4:0]) ^ (32'd1 << j[4:0]);
        b = y;
      end else begin
        a = x;
        b = y;
      end
      t_before = t;
      case (session)
        `PG_SESSION_ALU: in = alu_pattern(a, b, z, j >= CornerPatterns && j < CornerPatterns + WalkPatterns, applied);
        `PG_SESSION_SHIFT: in = shift_pattern(a, b, z, applied);
        default: in = mac_pattern(a, b, z, t, applied);
      endcase
      misr = misr_step(misr, in);
      if (patterns_file != 0)
        $fdisplay(
            patterns_file,
            "%0d %0d %0d %0d %0d %08h %08h %08h %0d %010h %010h",
            session,
            j,
            applied.op,
            applied.fn,
            applied.select,
            applied.a,
            applied.b,
            applied.imm,
            session == `PG_SESSION_MAC && j < CornerPatterns,
            t_before,
            in
        );
    end
  endfunction

  function automatic void port_session();
    bit [31:0] x;
    for (int j = 0; j < PortPatterns; j++) begin
      x = draw();
      void'(draw());
      void'(draw());
      misr = misr_step(misr, {8'h00, x});
    end
  endfunction

  initial begin
    string out_name;
    string patterns_name;
    int out;
    patterns_file = 0;
    if ($value$plusargs("PATTERNS=%s", patterns_name)) patterns_file = $fopen(patterns_name, "w");
    for (int session = 0; session < Sessions; session++) begin
      lfsr = `PG_LFSR_SEED + 32'(session);
      misr = '0;
      if (session < `PG_SESSION_MUX) operator_session(session);
      else port_session();
      signature[session] = misr;
    end
    if (patterns_file != 0) $fclose(patterns_file);

    if (!$value$plusargs("OUT=%s", out_name)) $fatal(1, "+OUT=FILE missing");
    out = $fopen(out_name, "w");
    if (out == 0) $fatal(1, "cannot write %s", out_name);
    $fdisplay(
        out, "// Generated by dv/model/selftest_signatures.sv from the reference model's operator");
    $fdisplay(out, "// functions (make selftest-signatures). Do not edit.");
    $fdisplay(out, "`include \"pg_defs.vh\"");
    $fdisplay(out, "");
    $fdisplay(out, "module pg_selftest_signatures (");
    $fdisplay(out, "    input  wire [           5:0] session,");
    $fdisplay(out, "    output reg  [`PG_MISR_W-1:0] signature");
    $fdisplay(out, ");");
    $fdisplay(out, "");
    $fdisplay(out, "  always @* begin");
    $fdisplay(out, "    case (session)");
    for (int session = 0; session < Sessions; session++)
    $fdisplay(
        out,
        "      6'd%0d: signature = 40'h%02h_%04h_%04h;",
        session,
        signature[session][39:32],
        signature[session][31:16],
        signature[session][15:0]
    );
    $fdisplay(out, "      default: signature = 40'h00_0000_0000;");
    $fdisplay(out, "    endcase");
    $fdisplay(out, "  end");
    $fdisplay(out, "");
    $fdisplay(out, "endmodule");
    $fclose(out);
    $display("selftest signatures: %0d sessions written to %s", Sessions, out_name);
    $finish;
  end

endmodule
