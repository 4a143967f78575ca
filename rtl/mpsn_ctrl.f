// =============================================================================
// mpsn_ctrl.f : Controller sources, default build
// =============================================================================
-f rtl/mpsn_common.f
rtl/ctrl/mpsn_engine_pkg.sv
rtl/ctrl/mpsn_host_pkg.sv
rtl/ctrl/mpsn_fault_pkg.sv
rtl/common/mpsn_delin.sv
rtl/ctrl/mpsn_engine_queue.sv
rtl/ctrl/mpsn_engine_send.sv
rtl/ctrl/mpsn_engine_pairs.sv
rtl/ctrl/mpsn_engine_start.sv
rtl/ctrl/mpsn_engine_events.sv
rtl/ctrl/mpsn_engine_notice.sv
rtl/ctrl/mpsn_engine_view.sv
rtl/ctrl/mpsn_engine_update.sv
rtl/ctrl/mpsn_engine_table.sv
rtl/ctrl/mpsn_engine_poll.sv
rtl/ctrl/mpsn_engine.sv
rtl/ctrl/mpsn_tx.sv
rtl/ctrl/mpsn_rx.sv
rtl/ctrl/mpsn_recovery.sv
rtl/ctrl/mpsn_ring_ctrl.sv
rtl/ctrl/mpsn_timebase.sv
rtl/ctrl/mpsn_host_router.sv
rtl/ctrl/mpsn_seq_pkg.sv
rtl/ctrl/mpsn_seq_issue.sv
rtl/ctrl/mpsn_seq_queue.sv
rtl/ctrl/mpsn_seq.sv
rtl/ctrl/mpsn_error_log.sv
rtl/ctrl/mpsn_csr.sv
rtl/ctrl/mpsn_apb_slave.sv
rtl/ctrl/mpsn_tap_pkg.sv
rtl/ctrl/mpsn_tap_ctrl.sv
rtl/ctrl/mpsn_tap_store.sv
rtl/ctrl/mpsn_tap_core.sv
rtl/ctrl/mpsn_tap.sv
rtl/ctrl/mpsn_ctrl.sv
