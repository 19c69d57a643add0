rtl/sync/jv_sync_pkg.sv
rtl/sync/jv_sync_rx.sv
rtl/sync/jv_sync_barrier.sv
rtl/sync/jv_sync_exec.sv
rtl/sync/jv_sync_host.sv
rtl/sync/jv_sync_tx.sv
rtl/sync/jv_sync.sv
