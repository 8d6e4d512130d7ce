`include "pg_defs.vh"

module pg_frontend_checker #(
    parameter int NUM_UNITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic hold,
    input logic core_running,
    input logic core_halted,
    input logic core_exception,
    input logic [NUM_UNITS-1:0] issue_valid,
    input logic [NUM_UNITS*`PG_SLOT_W-1:0] issue_slot,
    input logic [NUM_UNITS*32-1:0] issue_imm,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_a,
    input logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_read_b,
    input logic [NUM_UNITS-1:0] issue_use_a,
    input logic [NUM_UNITS-1:0] issue_use_b,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_a,
    input logic [NUM_UNITS*2*NUM_UNITS-1:0] issue_forward_b,
    input logic [NUM_UNITS-1:0] issue_capture,
    input logic [NUM_UNITS-1:0] issue_captured,
    input logic [NUM_UNITS*3-1:0] fmap_op,
    input logic [NUM_UNITS*2-1:0] fmap_mux,
    input logic [NUM_UNITS*NUM_UNITS*4-1:0] fmap_path,
    input logic router_split,
    input logic router_first,
    input logic router_wait,
    input logic id_stop,
    input logic id_exception,
    input logic issue_bundle_valid,
    input logic [`PG_PC_W-1:0] issue_pc,
    input logic s_ptcm_req_valid,
    input logic s_ptcm_req_ready,
    input logic s_ptcm_rsp_valid,
    input logic s_ptcm_rsp_ready,
    input logic [`PG_BUS_DW-1:0] s_ptcm_rsp_rdata,
    input logic [1:0] s_ptcm_rsp_err,
    input logic s_ptcm_rsp_last,
    input logic external_busy,
    input logic id_valid,
    input logic id_issue,
    input logic id_branch,
    input logic repair,
    input logic if2_valid,
    input logic [1:0] redirect_later
);

  localparam int ForwardWidth = 2 * NUM_UNITS;
  localparam int LsuBase = NUM_UNITS - 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // class and minor opcode of each issued slot
  logic [NUM_UNITS*3-1:0] issue_class;
  logic [NUM_UNITS*3-1:0] issue_op;
  logic [NUM_UNITS*`PG_REG_IDX_W-1:0] issue_rd;

  always_comb begin
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      issue_class[unit*3+:3] = issue_slot[unit*`PG_SLOT_W+29+:3];
      issue_op[unit*3+:3] = issue_slot[unit*`PG_SLOT_W+26+:3];
      issue_rd[unit*`PG_REG_IDX_W+:`PG_REG_IDX_W] = issue_slot[unit*`PG_SLOT_W+16+:`PG_REG_IDX_W];
    end
  end

  function automatic logic is_load(logic [2:0] class_field, logic [2:0] op);
    return class_field == `PG_CLASS_MEM && op <= `PG_MEM_LDBU;
  endfunction

  // register-file writes other than loads
  function automatic logic writes_register(logic [2:0] class_field, logic [2:0] op);
    case (class_field)
      `PG_CLASS_ALU: return op != `PG_ALU_CMP && op != `PG_ALU_CMPI;
      `PG_CLASS_SHIFT: return 1'b1;
      `PG_CLASS_MAC: return op == `PG_MAC_MUL || op == `PG_MAC_ACCRD;
      default: return 1'b0;
    endcase
  endfunction

  // module signals are passed as arguments so that assertions see sampled values
  function automatic logic duplicate_writer(
      logic [NUM_UNITS-1:0] valid, logic [NUM_UNITS*3-1:0] classes, logic [NUM_UNITS*3-1:0] ops,
      logic [NUM_UNITS*`PG_REG_IDX_W-1:0] destinations);
    logic [63:0] seen;
    seen = '0;
    for (int unit = 0; unit < NUM_UNITS; unit++) begin
      logic [`PG_REG_IDX_W-1:0] rd;
      rd = destinations[unit*`PG_REG_IDX_W+:`PG_REG_IDX_W];
      if (valid[unit] && (writes_register(
              classes[unit*3+:3], ops[unit*3+:3]
          ) || is_load(
              classes[unit*3+:3], ops[unit*3+:3]
          ))) begin
        if (seen[rd]) return 1'b1;
        seen[rd] = 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // issue packet
  a_packet_stable_under_hold :
  assert property (hold |=> $stable(
      issue_valid
  ) && $stable(
      issue_slot
  ) && $stable(
      issue_imm
  ) && $stable(
      issue_read_a
  ) && $stable(
      issue_read_b
  ) && $stable(
      issue_use_a
  ) && $stable(
      issue_use_b
  ) && $stable(
      issue_forward_a
  ) && $stable(
      issue_forward_b
  ) && $stable(
      issue_pc
  ));

  a_no_entry_under_hold :
  assert property (hold |=> !issue_bundle_valid);

  // a later issue cycle of a split bundle carries delayed operations only
  a_new_packet_is_a_bundle :
  assert property (!$past(hold) && (|issue_valid) && !issue_bundle_valid |->
                   (issue_valid & ~issue_captured) == '0);

  a_capture_in_first_cycle :
  assert property (!$past(hold) && (|issue_capture) |-> issue_bundle_valid);

  // router
  a_split_not_stopped :
  assert property (router_split |-> !id_stop && !id_exception);

  a_split_no_wait :
  assert property (router_split |-> !router_first && !router_wait);

  a_split_ends :
  assert property (router_split && !hold |-> ##[0:2*NUM_UNITS] !router_split || hold);

  a_one_writer_per_register :
  assert property (!duplicate_writer(issue_valid, issue_class, issue_op, issue_rd));

  a_not_running_no_issue :
  assert property (!core_running |-> !id_issue);

  a_halted_quiet :
  assert property (core_halted |-> !(|issue_valid) && !issue_bundle_valid);

  a_run_state :
  assert property (core_running != core_halted);

  a_exception_not_issued :
  assert property (core_exception |-> !issue_bundle_valid);

  generate
    for (genvar unit = 0; unit < NUM_UNITS; unit++) begin : g_unit
      wire [2:0] class_field = issue_class[unit*3+:3];

      a_capture_lane_quiet :
      assert property (issue_capture[unit] |-> !issue_valid[unit]);

      a_captured_executes :
      assert property (issue_captured[unit] |-> issue_valid[unit]);

      a_captured_no_path :
      assert property (issue_captured[unit] |->
                       issue_forward_a[unit*ForwardWidth+:ForwardWidth] == '0 &&
                       issue_forward_b[unit*ForwardWidth+:ForwardWidth] == '0);

      a_shift_healthy :
      assert property (issue_valid[unit] && class_field == `PG_CLASS_SHIFT |->
                       !fmap_op[3*unit+`PG_OPERATOR_SHIFT]);

      a_mac_healthy :
      assert property (issue_valid[unit] && class_field == `PG_CLASS_MAC |->
                       !fmap_op[3*unit+`PG_OPERATOR_MAC]);

      a_mux_a_healthy :
      assert property (issue_valid[unit] && issue_use_a[unit] |-> !fmap_mux[2*unit+`PG_OPERAND_A]);

      a_mux_b_healthy :
      assert property (issue_valid[unit] && issue_use_b[unit] |-> !fmap_mux[2*unit+`PG_OPERAND_B]);

      for (genvar producer = 0; producer < NUM_UNITS; producer++) begin : g_producer
        for (genvar path = 0; path < 2; path++) begin : g_path
          a_path_a_healthy :
          assert property (issue_valid[unit] && issue_use_a[unit] &&
                           issue_forward_a[unit*ForwardWidth+path*NUM_UNITS+producer] |->
                           !fmap_path[((2*unit+`PG_OPERAND_A)*NUM_UNITS+producer)*2+path]);

          a_path_b_healthy :
          assert property (issue_valid[unit] && issue_use_b[unit] &&
                           issue_forward_b[unit*ForwardWidth+path*NUM_UNITS+producer] |->
                           !fmap_path[((2*unit+`PG_OPERAND_B)*NUM_UNITS+producer)*2+path]);
        end
      end

      // CALL writes its link through unit 0, and JR and LOOPR hold unit 0 too
      a_control_to_exec :
      assert property (issue_valid[unit] && class_field == `PG_CLASS_CTRL |->
                       unit == 0 && issue_op[2:0] inside {`PG_CTRL_CALL, `PG_CTRL_JR, `PG_CTRL_LOOPR});

      a_forward_only_when_read :
      assert property (issue_valid[unit] |->
                       (issue_use_a[unit] || issue_forward_a[unit*ForwardWidth+:ForwardWidth] == '0) &&
                       (issue_use_b[unit] || issue_forward_b[unit*ForwardWidth+:ForwardWidth] == '0));

      a_one_result_path :
      assert property (issue_valid[unit] |-> $onehot0(
          issue_forward_a[unit*ForwardWidth+:NUM_UNITS]
      ) && $onehot0(
          issue_forward_b[unit*ForwardWidth+:NUM_UNITS]
      ));

      if (unit < LsuBase) begin : g_no_memory
        a_memory_on_load_store_units :
        assert property (!(issue_valid[unit] && class_field == `PG_CLASS_MEM));
      end else begin : g_load_store
        wire [2:0] op = issue_op[unit*3+:3];

        // the load writes in EX3, one cycle after a younger operation on the same port
        a_write_port_after_load :
        assert property (!hold && issue_valid[unit] && is_load(
            class_field, op
        ) |=> !(issue_valid[unit] && writes_register(
            class_field, op
        )));
      end
    end
  endgenerate

  // fetch
  a_decode_has_successor :
  assert property (core_running && id_valid |-> if2_valid);

  a_external_port_freezes :
  assert property (external_busy |-> !id_issue);

  a_queue_only_while_refilling :
  assert property ((|redirect_later) |-> !id_valid);

  a_branch_meets_empty_queue :
  assert property (id_issue && id_branch && !repair |-> !redirect_later[0]);

  // program tcm port
  a_ptcm_closed_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |-> !s_ptcm_req_ready);

  a_ptcm_response_held :
  assert property (s_ptcm_rsp_valid && !s_ptcm_rsp_ready |=> s_ptcm_rsp_valid && $stable(
      s_ptcm_rsp_rdata
  ) && $stable(
      s_ptcm_rsp_err
  ) && $stable(
      s_ptcm_rsp_last
  ));

  c_ptcm_request_waits :
  cover property (s_ptcm_req_valid && !s_ptcm_req_ready);

  c_repair :
  cover property (repair);

  c_split :
  cover property (router_split);

  c_capture :
  cover property (|issue_capture);

  c_path_wait :
  cover property (router_wait);

endmodule

bind pg_frontend pg_frontend_checker #(
    .NUM_UNITS(NUM_UNITS)
) u_pg_frontend_checker (
    .clk(clk),
    .rst_n(rst_n),
    .hold(hold),
    .core_running(core_running),
    .core_halted(core_halted),
    .core_exception(core_exception),
    .issue_valid(issue_valid),
    .issue_slot(issue_slot),
    .issue_imm(issue_imm),
    .issue_read_a(issue_read_a),
    .issue_read_b(issue_read_b),
    .issue_use_a(issue_use_a),
    .issue_use_b(issue_use_b),
    .issue_forward_a(issue_forward_a),
    .issue_forward_b(issue_forward_b),
    .issue_capture(issue_capture),
    .issue_captured(issue_captured),
    .fmap_op(fmap_op),
    .fmap_mux(fmap_mux),
    .fmap_path(fmap_path),
    .router_split(u_decode.split),
    .router_first(u_decode.route_first),
    .router_wait(u_decode.route_wait),
    .id_stop(id_stop),
    .id_exception(id_exception),
    .issue_bundle_valid(issue_bundle_valid),
    .issue_pc(issue_pc),
    .s_ptcm_req_valid(s_ptcm_req_valid),
    .s_ptcm_req_ready(s_ptcm_req_ready),
    .s_ptcm_rsp_valid(s_ptcm_rsp_valid),
    .s_ptcm_rsp_ready(s_ptcm_rsp_ready),
    .s_ptcm_rsp_rdata(s_ptcm_rsp_rdata),
    .s_ptcm_rsp_err(s_ptcm_rsp_err),
    .s_ptcm_rsp_last(s_ptcm_rsp_last),
    .external_busy(external_busy),
    .id_valid(u_decode.id_valid_reg),
    .id_issue(id_issue),
    .id_branch(id_branch),
    .repair(u_fetch.repair),
    .if2_valid(if2_valid),
    .redirect_later(u_fetch.redirect_valid_reg[2:1])
);
