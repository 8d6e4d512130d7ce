`include "pg_defs.vh"

module pg_boundary_checker (
    input logic clk,
    input logic rst_n,
    input logic core_running,
    input logic core_halted,
    input logic run_state,
    input logic run_resume,
    input logic run_start,
    input logic dbg_step,
    input logic split,
    input logic [1:0] taken_valid,
    input logic interrupt_mask,
    input logic reti_effect,
    input logic mask_write,
    input logic id_interrupt,
    input logic id_stop,
    input logic id_exception,
    input logic id_fault,
    input logic id_issue,
    input logic id_halt,
    input logic route_first,
    input logic halt_pending,
    input logic irq_take
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // where an interrupt may be taken
  a_take_not_in_split :
  assert property (id_interrupt |-> !split)
  else $error("interrupt taken between the issue cycles of a split bundle");

  a_take_not_in_delay_slot :
  assert property (id_interrupt |-> taken_valid == 2'b00)
  else $error("interrupt taken in a delay slot");

  a_take_not_masked :
  assert property (id_interrupt |-> !interrupt_mask)
  else $error("interrupt taken with the mask set");

  a_take_while_running :
  assert property (id_interrupt |-> run_state)
  else $error("interrupt taken by a core that is not running");

  a_acknowledge_while_running :
  assert property (irq_take |-> core_running && !core_halted)
  else $error("irq_take while the core is not running");

  a_acknowledge_follows_take :
  assert property (irq_take == $past(id_interrupt))
  else $error("irq_take is not the registered take");

  a_one_boundary_outcome :
  assert property ($onehot0({id_interrupt, id_stop, id_exception, id_fault, route_first}))
  else $error("two outcomes at one bundle boundary");

  // the mask is set from the take until a RETI takes effect, a START or a register write
  a_mask_set_by_take :
  assert property (id_interrupt |=> interrupt_mask)
  else $error("mask clear after an interrupt was taken");

  a_mask_rises_on_take :
  assert property (!$past(interrupt_mask) && interrupt_mask |-> $past(id_interrupt || mask_write))
  else $error("mask set without a take");

  a_mask_falls_on_return :
  assert property ($past(interrupt_mask) && !interrupt_mask |-> $past(reti_effect || run_start || mask_write))
  else $error("mask cleared without a RETI taking effect");

  // reset leaves no handler active
  a_mask_clear_after_reset :
  assert property (disable iff (1'b0) $rose(rst_n) |-> !interrupt_mask)
  else $error("interrupt mask set after reset");

  a_mask_write_while_halted :
  assert property (mask_write |-> core_halted)
  else $error("mask written while the core is not halted");

  // a step issues exactly one bundle, or takes the exception of that bundle
  logic stepping;
  int   step_bundles;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepping <= 1'b0;
      step_bundles <= 0;
    end else if (run_resume) begin
      stepping <= dbg_step;
      step_bundles <= 0;
    end else if (core_halted) begin
      stepping <= 1'b0;
    end else if (stepping && (route_first || id_exception || id_fault)) begin
      step_bundles <= step_bundles + 1;
    end
  end

  a_step_one_bundle :
  assert property (stepping |-> step_bundles <= 1)
  else $error("a step issued more than one bundle");

  a_step_ends_after_one :
  assert property (stepping && id_stop |-> step_bundles == 1 || halt_pending)
  else $error("a step ended before its bundle issued");

  a_no_take_in_step :
  assert property (stepping |-> !id_interrupt)
  else $error("interrupt taken during a step");

  c_take :
  cover property (id_interrupt);

  c_stop_in_delay_slot :
  cover property (id_stop && taken_valid != 2'b00);

  c_step_end :
  cover property (stepping && id_stop);

  c_mask_cleared_by_return :
  cover property (reti_effect && interrupt_mask);

  c_halt_operation :
  cover property (id_issue && id_halt);

endmodule

bind pg_core pg_boundary_checker u_pg_boundary_checker (
    .clk(clk),
    .rst_n(rst_n),
    .core_running(core_running),
    .core_halted(core_halted),
    .run_state(u_frontend.run_state),
    .run_resume(u_frontend.run_resume),
    .run_start(u_frontend.run_start),
    .dbg_step(dbg_step),
    .split(u_frontend.id_split),
    .taken_valid(u_frontend.taken_valid),
    .interrupt_mask(u_frontend.interrupt_mask),
    .reti_effect(u_frontend.reti_effect),
    .mask_write(access_ctrl_write && dbg_reg_index == `PG_DBG_CTRL_IMASK),
    .id_interrupt(u_frontend.id_interrupt),
    .id_stop(u_frontend.id_stop),
    .id_exception(u_frontend.id_exception),
    .id_fault(u_frontend.id_fault),
    .id_issue(u_frontend.id_issue),
    .id_halt(u_frontend.id_halt),
    .route_first(u_frontend.route_first),
    .halt_pending(u_frontend.u_boundary.halt_pending_reg),
    .irq_take(irq_take)
);
