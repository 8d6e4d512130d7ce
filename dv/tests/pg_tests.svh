  `include "test_smoke.svh"
  `include "test_reset_known.svh"
  `include "test_fault_common.svh"
  // the gate-level build runs these two tests alone, because the others reach RTL nets
`ifndef PG_GATE_LEVEL
  `include "test_isa_alu.svh"
  `include "test_isa_shift.svh"
  `include "test_isa_mac.svh"
  `include "test_isa_mem.svh"
  `include "test_isa_ctrl.svh"
  `include "test_ptcm_span.svh"
  `include "test_isa_illegal.svh"
  `include "test_fwd.svh"
  `include "test_cmp_branch.svh"
  `include "test_bank.svh"
  `include "test_ecc.svh"
  `include "test_multicore.svh"
  `include "test_axi_err.svh"
  `include "test_host.svh"
  `include "test_jtag.svh"
  `include "test_debug_bringup.svh"
  `include "test_reset.svh"
  `include "test_random.svh"
  `include "test_boot_cycles.svh"
  `include "test_jtag_openocd.svh"
  `include "test_review.svh"
  `include "test_mutant_regs.svh"
  `include "test_regs_arbitration.svh"
  `include "test_fault_random.svh"
  `include "test_fault_directed.svh"
  `include "test_kernel_run.svh"
  `include "test_kernel_perf.svh"
  `include "test_kernel_target.svh"
  `include "test_boot_repair_common.svh"
  `include "test_selftest_diagnosis.svh"
  `include "test_boot_repair_faults.svh"
  `include "test_boot_repair_engine.svh"
  `include "test_firewall.svh"
  `include "test_irq_common.svh"
  `include "test_irq_precise.svh"
  `include "test_irq_loops.svh"
  `include "test_irq_priority.svh"
  `include "test_irq_follows_task.svh"
  `include "test_irq_retake_offer.svh"
  `include "test_irq_remap_offer.svh"
  `include "test_task_remap.svh"
  `include "test_core_debug.svh"
  `include "test_debug_common.svh"
  `include "test_debug.svh"
  `include "test_debug_rst_n_result.svh"
  `include "test_host_halt.svh"
  `include "test_xfer_abort.svh"
  `include "test_firewall_walk.svh"
  `include "test_firewall_rights.svh"
  `include "test_mfsr_cycle.svh"
  `include "test_reset_domains.svh"
  `include "test_change_review.svh"
  `include "test_review_gaps.svh"
  `include "test_mix_review.svh"
  `include "test_lsu_mac.svh"
  `include "test_regs_contention.svh"
  `include "test_dup_detect.svh"
  `include "test_dup_review.svh"
  `include "test_regs_rights.svh"
  `include "test_boot_over_host.svh"
  `include "test_debug_host_race.svh"
  `include "test_debug_over_host.svh"
`endif

  // each test runs in a process of its own: Verilator puts the tasks that a process calls
  // into that process's function, and one function for the whole suite is more than the
  // C++ compiler copes with
  string test_catalog[$];
  int    selected_test = -1;
  bit    test_finished = 0;

`define PG_TEST(NAME) \
  initial begin \
    int number; \
    number = test_catalog.size(); \
    test_catalog.push_back(`"NAME`"); \
    wait (selected_test == number); \
    test_``NAME(); \
    test_finished = 1; \
  end

  `PG_TEST(smoke)
  `PG_TEST(reset_known)
`ifndef PG_GATE_LEVEL
  `PG_TEST(isa_alu)
  `PG_TEST(isa_shift)
  `PG_TEST(isa_mac)
  `PG_TEST(isa_mem)
  `PG_TEST(isa_ctrl)
  `PG_TEST(ptcm_span)
  `PG_TEST(isa_illegal)
  `PG_TEST(fwd)
  `PG_TEST(cmp_branch)
  `PG_TEST(bank)
  `PG_TEST(ecc)
  `PG_TEST(multicore)
  `PG_TEST(axi_err)
  `PG_TEST(host)
  `PG_TEST(jtag)
  `PG_TEST(debug_bringup)
  `PG_TEST(reset)
  `PG_TEST(random)
  `PG_TEST(boot_cycles)
  `PG_TEST(jtag_openocd)
  `PG_TEST(r2_merge_ext)
  `PG_TEST(r2_pred_forward)
  `PG_TEST(r2_default_mix)
  `PG_TEST(r2_uninit_store)
  `PG_TEST(dr1_write_port)
  `PG_TEST(dr18_mac_chain)
  `PG_TEST(dr19_defect_record)
  `PG_TEST(mutant_regs)
  `PG_TEST(regs_arbitration)
  `PG_TEST(regs_contention)
  `PG_TEST(fault_random)
  `PG_TEST(router_split_mac_in_flight)
  `PG_TEST(router_forwarding_fault)
  `PG_TEST(router_split_memory_order)
  `PG_TEST(router_split_mfsr)
  `PG_TEST(router_multi_cycle_split)
  `PG_TEST(router_hold_paths)
  `PG_TEST(router_unit0_control)
  `PG_TEST(router_predicated_producers)
  `PG_TEST(router_unrepairable)
  `PG_TEST(router_empty_map)
  `PG_TEST(router_two_faults)
  `PG_TEST(router_reroute)
  `PG_TEST(kernel_fir16)
  `PG_TEST(kernel_fir32)
  `PG_TEST(kernel_fft)
  `PG_TEST(kernel_dct)
  `PG_TEST(kernel_perf)
  `PG_TEST(kernel_target_fir16)
  `PG_TEST(kernel_target_fir32)
  `PG_TEST(kernel_target_fft)
  `PG_TEST(kernel_target_dct)
  `PG_TEST(selftest_operator)
  `PG_TEST(selftest_mux_path)
  `PG_TEST(selftest_clean)
`ifdef PG_TOPOFF_FAULT
  `PG_TEST(selftest_topoff)
`endif
  `PG_TEST(boot_one_fault_each)
  `PG_TEST(boot_single_multiplier)
  `PG_TEST(boot_master_failure)
  `PG_TEST(boot_diagnosis_incomplete)
  `PG_TEST(boot_no_candidate)
  `PG_TEST(boot_axi_errors)
  `PG_TEST(boot_reset_repair)
  `PG_TEST(boot_guard_declined)
  `PG_TEST(boot_master_stall)
  `PG_TEST(boot_all_declined)
  `PG_TEST(firewall)
  `PG_TEST(irq_precise)
  `PG_TEST(irq_loops)
  `PG_TEST(irq_priority)
  `PG_TEST(irq_follows_task)
  `PG_TEST(irq_retake_offer)
  `PG_TEST(irq_remap_offer)
  `PG_TEST(boot_tasks_ended_remap)
  `PG_TEST(mfsr_task_remap)
  `PG_TEST(boot_master_cleared)
  `PG_TEST(core_debug)
  `PG_TEST(debug_halt_step)
  `PG_TEST(jtag_reset_debug_access)
  `PG_TEST(debug_rst_n)
  `PG_TEST(debug_rst_n_result)
  `PG_TEST(host_halt_start)
  `PG_TEST(xfer_abort_barrier)
  `PG_TEST(xfer_abort_master)
  `PG_TEST(xfer_abort_burst)
  `PG_TEST(firewall_walk)
  `PG_TEST(firewall_host_chain)
  `PG_TEST(mfsr_cycle_split)
  `PG_TEST(reset_domains)
  `PG_TEST(cr_abort_write_burst)
  `PG_TEST(cr_abort_last_descriptor)
  `PG_TEST(cr_abort_idle)
  `PG_TEST(cr_host_chain_rights)
  `PG_TEST(cr_watchdog_read_wait)
  `PG_TEST(cr_mfsr_double_split)
  `PG_TEST(kr3_split_hold)
  `PG_TEST(dr7_fourth_issue)
  `PG_TEST(r2_6_failed_master)
  `PG_TEST(dr6_engine_store_pair)
  `PG_TEST(kr7_readout)
  `PG_TEST(kr7_accrd_load)
  `PG_TEST(kr6_full_bundle)
  `PG_TEST(dr9_remap_order)
  `PG_TEST(lsu_mac_bundle)
  `PG_TEST(lsu_mac_fault)
  `PG_TEST(lsu_mac_boot_repair)
  `PG_TEST(dup_zero_cycles)
  `PG_TEST(dup_random)
  `PG_TEST(dup_fault_random)
  `PG_TEST(dup_field_operator)
  `PG_TEST(dup_field_paths)
  `PG_TEST(dup_halt_bound)
  `PG_TEST(dup_dd1_rotation)
  `PG_TEST(dup_dd2_fir)
  `PG_TEST(dup_dd3_irq_once)
  `PG_TEST(dup_dd4_new_boot)
  `PG_TEST(dup_dd5_clear_race)
  `PG_TEST(dup_recovery)
  `PG_TEST(dup_holds)
  `PG_TEST(dup_control)
  `PG_TEST(dup_reset)
  `PG_TEST(regs_rights)
  `PG_TEST(boot_over_host_selftest)
  `PG_TEST(boot_over_host_rebind)
  `PG_TEST(debug_host_race)
  `PG_TEST(debug_over_host_selftest)
  `PG_TEST(debug_over_host_rebind)
`endif

  task automatic run_test(string name);
    #1;
    foreach (test_catalog[index]) if (test_catalog[index] == name) selected_test = index;
    if (selected_test < 0) begin
      fail($sformatf("unknown test %s", name));
      return;
    end
    wait (test_finished);
  endtask
