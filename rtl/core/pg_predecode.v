`include "pg_defs.vh"

module pg_predecode #(
    parameter NUM_UNITS = 6,
    parameter NUM_REGS = 64,
    parameter [NUM_UNITS*`PG_OPS_W-1:0] UNIT_OPS = {NUM_UNITS{3'b111}}
) (
    input  wire [    NUM_UNITS*`PG_SLOT_W-1:0] bundle,
    input  wire [                `PG_PC_W-1:0] pc,
    output wire [               NUM_UNITS-1:0] slot_execute,
    output wire [               NUM_UNITS-1:0] slot_mfsr,
    output wire [               NUM_UNITS-1:0] slot_predicated,
    output wire [               NUM_UNITS-1:0] dest_valid,
    output wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] dest_index,
    output wire [               NUM_UNITS-1:0] dest_load,
    output wire [               NUM_UNITS-1:0] dest_multiply,
    output wire [               NUM_UNITS-1:0] read_a_valid,
    output wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] read_a_index,
    output wire [               NUM_UNITS-1:0] read_b_valid,
    output wire [ NUM_UNITS*`PG_REG_IDX_W-1:0] read_b_index,
    output wire [               NUM_UNITS-1:0] pred_write_valid,
    output wire [NUM_UNITS*`PG_PRED_IDX_W-1:0] pred_write_index,
    output wire [            NUM_UNITS*32-1:0] immediate,
    output wire                                illegal,
    output wire                                ctrl_valid,
    output wire [                         2:0] ctrl_op,
    output wire [                `PG_PC_W-1:0] branch_target,
    output wire [                `PG_PC_W-1:0] return_address,
    output wire [                `PG_PC_W-1:0] loop_end,
    output wire                                loop_level,
    output wire [                        15:0] loop_count
);

  localparam [6:0] REG_LIMIT = NUM_REGS[6:0];

  wire [NUM_UNITS-1:0] slot_illegal;
  wire [NUM_UNITS-1:0] acc_write_valid;
  wire [NUM_UNITS*`PG_ACC_IDX_W-1:0] acc_write_index;

  // control operation fields of slot 0
  assign ctrl_valid = (bundle[`PG_F_CLASS] == `PG_CLASS_CTRL);
  assign ctrl_op = bundle[`PG_F_OP];
  assign branch_target = pc + bundle[`PG_PC_W-1:0];
  assign return_address = pc + 10'd3;
  assign loop_end = pc + bundle[`PG_F_LOOP_END];
  assign loop_level = bundle[`PG_F_LOOP_LEVEL];
  assign loop_count = {5'd0, bundle[`PG_F_LOOP_COUNT]};

  genvar s;
  generate
    for (s = 0; s < NUM_UNITS; s = s + 1) begin : g_slot
      localparam HAS_ALU = UNIT_OPS[s*`PG_OPS_W+`PG_OPS_ALU];
      localparam HAS_SHIFT = UNIT_OPS[s*`PG_OPS_W+`PG_OPS_SHIFT];
      localparam HAS_MAC = UNIT_OPS[s*`PG_OPS_W+`PG_OPS_MAC];
      localparam LOAD_STORE = (s >= NUM_UNITS - 2);
      localparam CONTROL = (s == 0);

      wire [`PG_SLOT_W-1:0] slot = bundle[s*`PG_SLOT_W+:`PG_SLOT_W];
      wire [2:0] class_field = slot[`PG_F_CLASS];
      wire [2:0] op = slot[`PG_F_OP];
      wire [3:0] fn = slot[`PG_F_FN];
      wire [`PG_REG_IDX_W-1:0] rd = slot[`PG_F_RD];
      wire [`PG_REG_IDX_W-1:0] ra = slot[`PG_F_RA];
      wire [`PG_REG_IDX_W-1:0] rb = slot[`PG_F_RB];
      wire rd_bad = ({1'b0, rd} >= REG_LIMIT);
      wire ra_bad = ({1'b0, ra} >= REG_LIMIT);
      wire rb_bad = ({1'b0, rb} >= REG_LIMIT);
      wire cond_bad = (slot[`PG_F_COND] > `PG_COND_GEU);

      reg execute;
      reg mfsr;
      reg bad;
      reg writes_rd;
      reg load;
      reg multiply;
      reg reads_a;
      reg a_is_rd;
      reg reads_b;
      reg b_is_rd;
      reg writes_pred;
      reg writes_acc;
      reg long_immediate;

      always @* begin
        execute = 1'b0;
        mfsr = 1'b0;
        bad = 1'b0;
        writes_rd = 1'b0;
        load = 1'b0;
        multiply = 1'b0;
        reads_a = 1'b0;
        a_is_rd = 1'b0;
        reads_b = 1'b0;
        b_is_rd = 1'b0;
        writes_pred = 1'b0;
        writes_acc = 1'b0;
        long_immediate = 1'b0;
        case (class_field)
          `PG_CLASS_NOP: begin
          end
          `PG_CLASS_ALU: begin
            execute = 1'b1;
            case (op)
              `PG_ALU_RR: begin
                writes_rd = 1'b1;
                if (fn == `PG_FN_MFSR) begin
                  mfsr = 1'b1;
                end else begin
                  reads_a = 1'b1;
                  reads_b = (fn != `PG_FN_MOV);
                end
                bad = (fn > `PG_FN_MFSR);
              end
              `PG_ALU_MOVI: begin
                writes_rd = 1'b1;
                long_immediate = 1'b1;
              end
              `PG_ALU_MOVHI: begin
                writes_rd = 1'b1;
                reads_a = 1'b1;
                a_is_rd = 1'b1;
                long_immediate = 1'b1;
              end
              `PG_ALU_CMP: begin
                writes_pred = 1'b1;
                reads_a = 1'b1;
                reads_b = 1'b1;
                bad = cond_bad;
              end
              `PG_ALU_CMPI: begin
                writes_pred = 1'b1;
                reads_a = 1'b1;
                bad = cond_bad;
              end
              default: begin
                writes_rd = 1'b1;
                reads_a   = 1'b1;
              end
            endcase
            bad = bad || !HAS_ALU;
          end
          `PG_CLASS_SHIFT: begin
            execute   = 1'b1;
            writes_rd = 1'b1;
            reads_a   = 1'b1;
            case (op)
              `PG_SHIFT_RR: begin
                reads_b = 1'b1;
                bad = (fn > `PG_SFN_SSHL);
              end
              `PG_SHIFT_RI: bad = (fn > `PG_SFN_SSHL);
              `PG_SHIFT_SAT: bad = 1'b0;
              default: bad = 1'b1;
            endcase
            bad = bad || !HAS_SHIFT;
          end
          `PG_CLASS_MAC: begin
            execute = 1'b1;
            case (op)
              `PG_MAC_MUL: begin
                writes_rd = 1'b1;
                multiply  = 1'b1;
                reads_a   = 1'b1;
                reads_b   = 1'b1;
              end
              `PG_MAC_MAC, `PG_MAC_MSU, `PG_MAC_MACZ: begin
                writes_acc = 1'b1;
                reads_a = 1'b1;
                reads_b = 1'b1;
              end
              `PG_MAC_ACCRD: begin
                writes_rd = 1'b1;
                multiply  = 1'b1;
              end
              `PG_MAC_ACCWR: begin
                writes_acc = 1'b1;
                reads_a = 1'b1;
              end
              default: bad = 1'b1;
            endcase
            bad = bad || !HAS_MAC;
          end
          `PG_CLASS_MEM: begin
            execute = 1'b1;
            reads_a = 1'b1;
            if (op <= `PG_MEM_LDBU) begin
              writes_rd = 1'b1;
              load = 1'b1;
            end else begin
              reads_b = 1'b1;
              b_is_rd = 1'b1;
            end
            bad = !LOAD_STORE;
          end
          `PG_CLASS_CTRL: begin
            case (op)
              `PG_CTRL_CALL: begin
                execute = 1'b1;
                writes_rd = 1'b1;
                long_immediate = 1'b1;
              end
              `PG_CTRL_JR: bad = ra_bad;
              `PG_CTRL_LOOP: bad = (slot[`PG_F_LOOP_END] < 10'd3);
              `PG_CTRL_LOOPR: bad = ra_bad || (slot[`PG_F_LOOP_END] < 10'd3);
              `PG_CTRL_BR, `PG_CTRL_RETI, `PG_CTRL_HALT: bad = 1'b0;
              default: bad = 1'b1;
            endcase
            bad = bad || !CONTROL;
          end
          default: bad = 1'b1;
        endcase

        // register fields in use
        if ((writes_rd || a_is_rd || b_is_rd) && rd_bad) begin
          bad = 1'b1;
        end
        if (reads_a && !a_is_rd && ra_bad) begin
          bad = 1'b1;
        end
        if (reads_b && !b_is_rd && rb_bad) begin
          bad = 1'b1;
        end
      end

      assign slot_execute[s] = execute;
      assign slot_mfsr[s] = mfsr;
      assign slot_illegal[s] = bad;
      assign slot_predicated[s] = (slot[`PG_F_PRED] != 3'd0) || slot[`PG_F_PSENSE];
      assign dest_valid[s] = writes_rd;
      assign dest_index[s*`PG_REG_IDX_W+:`PG_REG_IDX_W] = rd;
      assign dest_load[s] = load;
      assign dest_multiply[s] = multiply;
      assign read_a_valid[s] = reads_a;
      assign read_a_index[s*`PG_REG_IDX_W+:`PG_REG_IDX_W] = a_is_rd ? rd : ra;
      assign read_b_valid[s] = reads_b;
      assign read_b_index[s*`PG_REG_IDX_W+:`PG_REG_IDX_W] = b_is_rd ? rd : rb;
      assign pred_write_valid[s] = writes_pred;
      assign pred_write_index[s*`PG_PRED_IDX_W+:`PG_PRED_IDX_W] = slot[`PG_F_PD];
      assign acc_write_valid[s] = writes_acc;
      assign acc_write_index[s*`PG_ACC_IDX_W+:`PG_ACC_IDX_W] = slot[`PG_F_ACC];

      // call link value is placed here, mfsr values in decode
      if (CONTROL) begin : g_link
        assign immediate[s*32+:32] = (class_field == `PG_CLASS_CTRL) ?
            {{(32 - `PG_PC_W) {1'b0}}, return_address} :
            long_immediate ? {{16{slot[15]}}, slot[`PG_F_IMM16]} :
            {{22{slot[9]}}, slot[`PG_F_IMM10]};
      end else begin : g_plain
        assign immediate[s*32+:32] = long_immediate ? {{16{slot[15]}}, slot[`PG_F_IMM16]} :
            {{22{slot[9]}}, slot[`PG_F_IMM10]};
      end
    end
  endgenerate

  // duplicate destinations
  reg duplicate;
  integer i;
  integer j;

  always @* begin
    duplicate = 1'b0;
    for (i = 0; i < NUM_UNITS; i = i + 1) begin
      for (j = i + 1; j < NUM_UNITS; j = j + 1) begin
        if (dest_valid[i] && dest_valid[j] &&
            (dest_index[i*`PG_REG_IDX_W+:`PG_REG_IDX_W] ==
             dest_index[j*`PG_REG_IDX_W+:`PG_REG_IDX_W])) begin
          duplicate = 1'b1;
        end
        if (pred_write_valid[i] && pred_write_valid[j] &&
            (pred_write_index[i*`PG_PRED_IDX_W+:`PG_PRED_IDX_W] ==
             pred_write_index[j*`PG_PRED_IDX_W+:`PG_PRED_IDX_W])) begin
          duplicate = 1'b1;
        end
        if (acc_write_valid[i] && acc_write_valid[j] &&
            (acc_write_index[i*`PG_ACC_IDX_W+:`PG_ACC_IDX_W] ==
             acc_write_index[j*`PG_ACC_IDX_W+:`PG_ACC_IDX_W])) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  assign illegal = (|slot_illegal) || duplicate;

endmodule
