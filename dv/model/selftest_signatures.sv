// Generator of the self-test signature table and pattern listing, from the reference model's
// operator functions. The top-off patterns are read from the self-test's own constant table
// (pg_selftest_topoff, instantiated here), so the signatures cover exactly what the hardware
// applies. +OUT=FILE writes the Verilog table, +PATTERNS=FILE lists every pattern as session,
// index, op, fn, select (condition or shift amount), operand a, operand b, immediate, test
// accumulator load, test accumulator before the pattern, MISR input and kind (c corner, w walk,
// r random, t top-off, v the value of a mux or forwarding session pattern).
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

  // the self-test's top-off table
  logic [1:0] topoff_operator;
  logic [7:0] topoff_index;
  logic [8:0] topoff_count;
  logic [2:0] topoff_op;
  logic [3:0] topoff_fn;
  logic [4:0] topoff_select;
  logic [31:0] topoff_a;
  logic [31:0] topoff_b;
  logic [31:0] topoff_imm;
  logic topoff_load;
  logic [39:0] topoff_t;

  pg_selftest_topoff u_topoff (
      .operator(topoff_operator),
      .index(topoff_index),
      .count(topoff_count),
      .op(topoff_op),
      .fn(topoff_fn),
      .select(topoff_select),
      .operand_a(topoff_a),
      .operand_b(topoff_b),
      .immediate(topoff_imm),
      .acc_load(topoff_load),
      .acc_value(topoff_t)
  );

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

  // operation and inputs of a corner, walk or random pattern, chosen from z
  function automatic applied_t alu_applied(bit [31:0] a, bit [31:0] b, bit [31:0] z, bit walk);
    applied_t applied;
    int op;
    int fn;
    int cond;
    op = int'(z[2:0]);
    if (walk) op = z[0] ? ALU_CMPI : ALU_CMP;
    fn = int'(z[6:3]);
    if (fn > FN_MOV) fn = fn - 5;
    cond = int'(z[9:7]);
    if (cond >= 6) cond = cond - 2;
    applied = '{op, fn, 0, a, b, ~b};
    if (op != ALU_RR && op != ALU_CMP) applied = '{op, fn, 0, a, ~b, b};
    if (op == ALU_CMP || op == ALU_CMPI) applied.select = cond;
    return applied;
  endfunction

  function automatic applied_t shift_applied(bit [31:0] a, bit [31:0] b, bit [31:0] z);
    int amount;
    int fn;
    amount = int'(b[4:0]);
    fn = int'(z[2:0]);
    if (fn > SFN_SSHL) return '{SHIFT_SAT, 0, amount, a, 32'(~b[4:0]), 0};
    if (z[3]) return '{SHIFT_RI, fn, amount, a, 32'(~b[4:0]), 0};
    return '{SHIFT_RR, fn, int'(~b[4:0]), a, 32'(b[4:0]), 0};
  endfunction

  function automatic applied_t mac_applied(bit [31:0] a, bit [31:0] b, bit [31:0] z);
    int op;
    op = int'(z[5:3]);
    if (op >= 6) op = MAC_MAC;
    return '{op, int'(z[2:0]), (op == MAC_ACCRD) ? int'(z[10:6]) : 0, a, b, 0};
  endfunction

  // MISR input of an applied pattern, from the model's operator functions
  function automatic bit [39:0] alu_in(applied_t applied);
    bit [31:0] a;
    bit [31:0] second;
    bit [31:0] r;
    a = applied.a;
    second = (applied.op == ALU_RR || applied.op == ALU_CMP) ? applied.b : applied.imm;
    case (applied.op)
      ALU_RR: r = alu_rr(applied.fn, a, second);
      ALU_ADDI: r = alu_rr(FN_ADD, a, second);
      ALU_MOVI: r = second;
      ALU_MOVHI: r = {second[15:0], a[15:0]};
      ALU_CMP, ALU_CMPI: r = 32'(compare(applied.select, a, second));
      ALU_ANDI: r = alu_rr(FN_AND, a, second);
      default: r = alu_rr(FN_OR, a, second);
    endcase
    return {8'h00, r};
  endfunction

  function automatic bit [39:0] shift_in(applied_t applied);
    int amount;
    if (applied.op == SHIFT_SAT)
      return {sat_clamps(applied.a, applied.select), 7'd0, saturate(applied.a, applied.select)};
    amount = (applied.op == SHIFT_RR) ? int'(applied.b[4:0]) : applied.select;
    return {applied.fn == SFN_SSHL && sshl_saturates(applied.a, amount), 7'd0, shift(applied.fn, applied.a, amount)};
  endfunction

  function automatic bit [39:0] mac_in(applied_t applied, inout bit [39:0] t);
    bit [39:0] p;
    bit [31:0] r;
    bit f;
    p = product(applied.fn, applied.a, applied.b);
    r = p[31:0];
    f = 1'b0;
    case (applied.op)
      MAC_MUL:  ;
      MAC_MAC:  t = t + p;
      MAC_MSU:  t = t - p;
      MAC_MACZ: t = p;
      MAC_ACCRD: begin
        r = acc_readout(t, applied.select, applied.fn);
        f = readout_clamps(t, applied.select, applied.fn);
      end
      default: begin
        t = {{8{applied.a[31]}}, applied.a};
        r = 32'd0;
      end
    endcase
    return t ^ {8'h00, r} ^ {f, 39'd0};
  endfunction

  task automatic list_pattern(int session, int j, applied_t applied, bit load, bit [39:0] t_before,
                              bit [39:0] in, byte kind);
    if (patterns_file != 0)
      $fdisplay(
          patterns_file,
          "%0d %0d %0d %0d %0d %08h %08h %08h %0d %010h %010h %c",
          session,
          j,
          applied.op,
          applied.fn,
          applied.select,
          applied.a,
          applied.b,
          applied.imm,
          load,
          t_before,
          in,
          kind
      );
  endtask

  // corner, walk and random patterns from the LFSR, then the top-off patterns of the table
  task automatic operator_session(int session);
    bit [31:0] x;
    bit [31:0] y;
    bit [31:0] z;
    bit [31:0] a;
    bit [31:0] b;
    bit [39:0] t;
    bit [39:0] t_before;
    bit [39:0] in;
    bit load;
    byte kind;
    applied_t applied;
    t = '0;
    for (int j = 0; j < OperatorPatterns; j++) begin
      x = draw();
      y = draw();
      z = draw();
      load = 1'b0;
      if (j < CornerPatterns) begin
        kind = "c";
        a = CornerV[j%8];
        b = CornerV[(j>>3)%8];
        if (session == `PG_SESSION_MAC) begin
          t = CornerW[z[15:13]];
          load = 1'b1;
        end
      end else if (j < CornerPatterns + WalkPatterns && session == `PG_SESSION_ALU) begin
        kind = "w";
        a = x;
        b = x ^ (32'd1 << j[4:0]);
      end else if (j < CornerPatterns + WalkPatterns && session == `PG_SESSION_SHIFT) begin
        kind = "w";
        a = signed_right(x, (z[2:0] > 3'd4) ? ~y[4:0] : y[4:0]) ^ (32'd1 << j[4:0]);
        b = y;
      end else begin
        kind = (j < CornerPatterns + WalkPatterns) ? "w" : "r";
        a = x;
        b = y;
      end
      t_before = t;
      case (session)
        `PG_SESSION_ALU: begin
          applied = alu_applied(a, b, z, j >= CornerPatterns && j < CornerPatterns + WalkPatterns);
          in = alu_in(applied);
        end
        `PG_SESSION_SHIFT: begin
          applied = shift_applied(a, b, z);
          in = shift_in(applied);
        end
        default: begin
          applied = mac_applied(a, b, z);
          in = mac_in(applied, t);
        end
      endcase
      misr = misr_step(misr, in);
      list_pattern(session, j, applied, load, t_before, in, kind);
    end
    topoff_operator = 2'(session);
    topoff_index = '0;
    #1;
    for (int k = 0; k < int'(topoff_count); k++) begin
      topoff_index = k[7:0];
      #1;
      applied = '{int'(topoff_op), int'(topoff_fn), int'(topoff_select), topoff_a, topoff_b, topoff_imm};
      load = (session == `PG_SESSION_MAC) && topoff_load;
      if (load) t = topoff_t;
      t_before = t;
      case (session)
        `PG_SESSION_ALU: in = alu_in(applied);
        `PG_SESSION_SHIFT: in = shift_in(applied);
        default: in = mac_in(applied, t);
      endcase
      misr = misr_step(misr, in);
      list_pattern(session, OperatorPatterns + k, applied, load, t_before, in, "t");
    end
  endtask

  // mux and forwarding sessions: the value x of each pattern
  task automatic port_session(int session);
    bit [31:0] x;
    for (int j = 0; j < PortPatterns; j++) begin
      x = draw();
      void'(draw());
      void'(draw());
      misr = misr_step(misr, {8'h00, x});
      list_pattern(session, j, '{0, 0, 0, x, 0, 0}, 1'b0, '0, {8'h00, x}, "v");
    end
  endtask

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
      else port_session(session);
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
