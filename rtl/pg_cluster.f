+incdir+rtl/include
-f rtl/core/pg_core.f
rtl/lib/pg_sync.v
rtl/lib/pg_sync_async_reset.v
rtl/lib/pg_fifo.v
rtl/cluster/pg_bus_slice.v
rtl/cluster/pg_xbar_decode.v
rtl/cluster/pg_firewall.v
rtl/cluster/pg_xbar_arbiter.v
rtl/cluster/pg_xbar_initiator.v
rtl/cluster/pg_xbar_target.v
rtl/cluster/pg_xbar.v
rtl/cluster/pg_axi_mgr.v
rtl/cluster/pg_tap.v
rtl/cluster/pg_debug_tck.v
rtl/cluster/pg_debug.v
rtl/cluster/pg_xfer.v
rtl/cluster/pg_repair_port.v
rtl/cluster/pg_repair_regs.v
rtl/cluster/pg_core_regs.v
rtl/cluster/pg_irq.v
rtl/cluster/pg_engine_kat.v
rtl/cluster/pg_engine_prep.v
rtl/cluster/pg_engine_search.v
rtl/cluster/pg_engine.v
rtl/cluster/pg_regs.v
rtl/cluster/pg_host.v
rtl/cluster/pg_coord_local.v
rtl/cluster/pg_coord_global.v
rtl/cluster/pg_coord.v
rtl/cluster/pg_cluster.v
