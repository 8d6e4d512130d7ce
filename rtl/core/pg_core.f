+incdir+rtl/include
rtl/ram/fakeram7_2048x39.v
rtl/ram/fakeram7_256x256.v
rtl/ram/pg_ram_sp.v
rtl/core/pg_secded_enc.v
rtl/core/pg_secded_dec.v
rtl/core/pg_dtcm.v
rtl/core/pg_dtcm_ext.v
rtl/core/pg_merge_buffer.v
rtl/core/pg_lsu.v
rtl/core/pg_alu.v
rtl/core/pg_shifter.v
rtl/core/pg_mac.v
rtl/core/pg_unit.v
rtl/core/pg_regfile.v
rtl/core/pg_predfile.v
rtl/core/pg_accfile.v
rtl/core/pg_exec.v
rtl/core/pg_dup_compare.v
rtl/core/pg_dup_report.v
rtl/core/pg_misr.v
rtl/core/pg_selftest_signatures.v
rtl/core/pg_selftest_topoff.v
rtl/core/pg_selftest_pattern.v
rtl/core/pg_selftest_bus.v
rtl/core/pg_selftest.v
rtl/core/pg_loop_next.v
rtl/core/pg_ptcm.v
rtl/core/pg_fetch.v
rtl/core/pg_predecode.v
rtl/core/pg_operand_hazard.v
rtl/core/pg_capability.v
rtl/core/pg_scoreboard.v
rtl/core/pg_router.v
rtl/core/pg_dup_choice.v
rtl/core/pg_decode.v
rtl/core/pg_boundary.v
rtl/core/pg_frontend.v
rtl/core/pg_core.v
