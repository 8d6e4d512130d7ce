package pg_tb_pkg;

  // check counters
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $error("[%0d] %s", cycle, what);
    end
  endfunction

  function automatic void fail(string what);
    checks_failed++;
    $error("[%0d] %s", cycle, what);
  endfunction

  // protocol rules count only when broken
  function automatic void require(bit condition, string what);
    if (!condition) fail(what);
  endfunction

  function automatic void note(string what);
    $display("[%0d] %s", cycle, what);
  endfunction

  // xorshift generator, so both simulators draw the same numbers for a seed
  class pg_rng;
    bit [31:0] state;

    function new(int unsigned seed);
      state = seed ^ 32'h9E37_79B9;
      if (state == 0) state = 32'h1234_5678;
      void'(next());
      void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return next() % limit;
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit percent(int unsigned chance);
      return below(100) < chance;
    endfunction
  endclass

  // one accepted AXI write beat
  typedef struct {
    bit [4:0]   id;
    bit [31:0]  addr;
    bit [127:0] data;
    bit [15:0]  strb;
    bit [1:0]   resp;
    longint unsigned cycle;
  } axi_beat_t;

  // writes seen at the observation points, per core and destination
  localparam int OBSERVED_CORES = 8;
  localparam int OBSERVED_REGS = 64;
  bit [31:0] observed_regs[OBSERVED_CORES][OBSERVED_REGS][$];
  bit        observed_preds[OBSERVED_CORES][8][$];
  bit [39:0] observed_accs[OBSERVED_CORES][4][$];
  int unsigned observed_issues[OBSERVED_CORES];
  longint    observed_first_issue[OBSERVED_CORES];

  // interrupt takes and issue cycles, per core
  typedef struct {
    longint unsigned cycle;
    int source;
    int issues;
    int vector_pc;
  } irq_seen_t;
  irq_seen_t observed_irq_takes[OBSERVED_CORES][$];
  longint unsigned observed_issue_cycles[OBSERVED_CORES][$];

  // register block accesses at the crossbar's initiator ports: the edge that first sampled the
  // request valid and the edge of the response handshake
  typedef struct {
    int initiator;
    bit [31:0] addr;
    bit write;
    bit [31:0] rdata;
    bit [1:0] err;
    longint unsigned issued;
    longint unsigned answered;
  } bus_access_t;
  bus_access_t observed_csr_accesses[$];

  function automatic void clear_observed();
    for (int core = 0; core < OBSERVED_CORES; core++) begin
      for (int r = 0; r < OBSERVED_REGS; r++) observed_regs[core][r].delete();
      for (int p = 0; p < 8; p++) observed_preds[core][p].delete();
      for (int a = 0; a < 4; a++) observed_accs[core][a].delete();
      observed_issues[core] = 0;
      observed_first_issue[core] = -1;
      observed_irq_takes[core].delete();
      observed_issue_cycles[core].delete();
    end
    observed_csr_accesses.delete();
  endfunction

  // Hsiao SECDED check bits of the data TCM: H column (c6..c0) of each data bit
  localparam bit [6:0] HSIAO_COLUMN[32] = '{
      7'b0001011, 7'b0010011, 7'b0100011, 7'b1000011, 7'b0001101, 7'b0010101, 7'b0100101, 7'b1000101,
      7'b0011001, 7'b0101001, 7'b1001001, 7'b0110001, 7'b1010001, 7'b0001110, 7'b0010110, 7'b0100110,
      7'b1000110, 7'b0011010, 7'b0101010, 7'b1001010, 7'b0110010, 7'b1010010, 7'b1100010, 7'b0011100,
      7'b0101100, 7'b1001100, 7'b0110100, 7'b1010100, 7'b1100100, 7'b1011000, 7'b1101000, 7'b1110000};

  function automatic bit [6:0] hsiao_check(bit [31:0] data);
    bit [6:0] check_bits;
    check_bits = '0;
    for (int index = 0; index < 32; index++) if (data[index]) check_bits ^= HSIAO_COLUMN[index];
    return check_bits;
  endfunction

  // effective operator mix: an all-zero UNIT_OPS selects the default mix
  function automatic bit [2:0] unit_mix(bit [191:0] unit_ops, int num_cores, int num_units, int core,
                                        int unit);
    bit [2:0] ops;
    if (unit_ops == '0) begin
      ops = 3'b001;
      if (unit == 0 || ((unit == 2 || unit == 3) && unit < num_units - 2) ||
          (unit == num_units - 1 && num_units < 5)) ops[1] = 1'b1;
      ops[2] = 1'b1;
      return ops;
    end
    return unit_ops[3*(core*num_units+unit)+:3];
  endfunction

endpackage
