+incdir+rtl
rtl/gz_pkg.sv
rtl/gz_hash_pkg.sv
rtl/gz_comp_pkg.sv
rtl/gz_match_pkg.sv
rtl/common/gz_delay.sv
rtl/common/gz_dleft_choose.sv
rtl/common/gz_fifo.sv
rtl/common/gz_ram_1p.sv
rtl/common/gz_rf_1r1w.sv
-f rtl/gz_macros_sim.f
rtl/gz_idle.sv
rtl/gz_comp_queue.sv
rtl/gz_comp_core.sv
rtl/gz_comp.sv
rtl/gz_match_ring.sv
rtl/gz_match_pool.sv
rtl/gz_match_dir.sv
rtl/gz_match_coll.sv
rtl/gz_match_engine.sv
rtl/gz_match.sv
rtl/gz_txn.sv
dv/unit/match/tb_txn.sv
