+incdir+rtl

// PACKAGES
rtl/gz_pkg.sv
rtl/gz_hash_pkg.sv
rtl/gz_comp_pkg.sv
rtl/gz_match_pkg.sv

// COMMON
rtl/common/gz_delay.sv
rtl/common/gz_dleft_choose.sv
rtl/common/gz_dleft_stash.sv
rtl/common/gz_fifo.sv
rtl/common/gz_ram_1p.sv
rtl/common/gz_rf_1r1w.sv
rtl/common/gz_rst_sync.sv

// UNITS
rtl/gz_probe.sv
rtl/gz_dict_run.sv
rtl/gz_dict.sv
rtl/gz_trans_keys.sv
rtl/gz_trans.sv
rtl/gz_trig.sv
rtl/gz_ctrl.sv
rtl/gz_idle.sv
rtl/gz_comp_core.sv
rtl/gz_comp_queue.sv
rtl/gz_comp.sv
rtl/gz_match_ring.sv
rtl/gz_match_pool.sv
rtl/gz_match_dir.sv
rtl/gz_match_coll.sv
rtl/gz_match_engine.sv
rtl/gz_match.sv
rtl/gz_txn.sv
rtl/gz_trace_intake.sv
rtl/gz_trace.sv
rtl/gz_sweep.sv
rtl/gz_regs_cmd.sv
rtl/gz_regs_tbl.sv
rtl/gz_regs_stat.sv
rtl/gz_regs.sv
rtl/gz_ela.sv
