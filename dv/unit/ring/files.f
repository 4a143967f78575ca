+incdir+rtl
rtl/mpsn_pkg.sv
rtl/ctrl/mpsn_engine_pkg.sv
rtl/ctrl/mpsn_fault_pkg.sv
rtl/common/mpsn_delin.sv
rtl/ctrl/mpsn_engine_queue.sv
rtl/ctrl/mpsn_engine_pairs.sv
rtl/ctrl/mpsn_engine_start.sv
rtl/ctrl/mpsn_engine_events.sv
rtl/ctrl/mpsn_engine_notice.sv
rtl/ctrl/mpsn_engine_view.sv
rtl/ctrl/mpsn_engine_update.sv
rtl/ctrl/mpsn_engine_table.sv
rtl/ctrl/mpsn_engine_send.sv
rtl/ctrl/mpsn_engine_poll.sv
rtl/ctrl/mpsn_engine.sv
rtl/ctrl/mpsn_tx.sv
rtl/ctrl/mpsn_rx.sv
rtl/ctrl/mpsn_recovery.sv
rtl/ctrl/mpsn_ring_ctrl.sv
rtl/ctrl/mpsn_error_log.sv
dv/unit/ring/mpsn_ring_model.sv
dv/unit/ring/mpsn_ring_ctrl_tb.sv
