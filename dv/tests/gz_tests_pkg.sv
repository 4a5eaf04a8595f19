// Tests of the Guzheng-ELA top level, one class per +test name.
package gz_tests_pkg;
  import gz_regmap_pkg::*;
  import gz_model_pkg::*;
  import gz_env_pkg::*;
  import gz_axi_pkg::*;
  import gz_trace_check_pkg::*;

  `include "gz_test_base.sv"
  `include "gz_test_tables.sv"
  `include "gz_test_ctrl.sv"
  `include "gz_test_trace.sv"
  `include "gz_test_trace_order.sv"
  `include "gz_test_txn.sv"
  `include "gz_test_matcher.sv"
  `include "gz_test_stream.sv"
  `include "gz_test_trace_wmark.sv"
  `include "gz_test_events.sv"

  class gz_test_factory;
    static function gz_test create(string name, virtual gz_bus_if vif);
      case (name)
        "smoke": begin
          gz_test_smoke test = new(vif);
          return test;
        end
        "random": begin
          gz_test_random test = new(vif);
          return test;
        end
        "chatter_10k": begin
          gz_test_chatter test = new(vif);
          return test;
        end
        "trigger_latency": begin
          gz_test_trigger test = new(vif);
          return test;
        end
        "fill": begin
          gz_test_fill test = new(vif);
          return test;
        end
        "corner": begin
          gz_test_corner test = new(vif);
          return test;
        end
        "reads_chatter": begin
          gz_test_reads test = new(vif);
          return test;
        end
        "reset": begin
          gz_test_reset test = new(vif);
          return test;
        end
        "apb": begin
          gz_test_apb test = new(vif);
          return test;
        end
        "trace_basic": begin
          gz_test_trace_basic test = new(vif);
          return test;
        end
        "trace_wrap": begin
          gz_test_trace_wrap test = new(vif);
          return test;
        end
        "trace_error_mid": begin
          gz_test_trace_error_mid test = new(vif);
          return test;
        end
        "trace_err_resume": begin
          gz_test_trace_err_resume test = new(vif);
          return test;
        end
        "sweep_states": begin
          gz_test_sweep test = new(vif, "sweep_states", gz_fields::TableState);
          return test;
        end
        "sweep_trans": begin
          gz_test_sweep test = new(vif, "sweep_trans", gz_fields::TableTrans);
          return test;
        end
        "sweep_live": begin
          gz_test_sweep_live test = new(vif);
          return test;
        end
        "sweep_cancel": begin
          gz_test_sweep_cancel test = new(vif);
          return test;
        end
        "sweep_dir": begin
          gz_test_sweep_dir test = new(vif);
          return test;
        end
        "reset_axi": begin
          gz_test_reset_axi test = new(vif);
          return test;
        end
        "txn_back_to_back": begin
          gz_test_txn_back_to_back test = new(vif);
          return test;
        end
        "txn_runaway": begin
          gz_test_txn_runaway test = new(vif);
          return test;
        end
        "txn_limits": begin
          gz_test_txn_limits test = new(vif);
          return test;
        end
        "txn_runaway_key": begin
          gz_test_txn_runaway_key test = new(vif);
          return test;
        end
        "txn_learn_mid": begin
          gz_test_txn_learn_mid test = new(vif);
          return test;
        end
        "txn_c2": begin
          gz_test_txn_threshold test = new(vif, "txn_c2", 2);
          return test;
        end
        "txn_c1023": begin
          gz_test_txn_threshold test = new(vif, "txn_c1023", 1023);
          return test;
        end
        "txn_gap": begin
          gz_test_txn_gap test = new(vif);
          return test;
        end
        "txn_collide": begin
          gz_test_txn_collide test = new(vif);
          return test;
        end
        "txn_pool2048": begin
          gz_test_txn_pool2048 test = new(vif);
          return test;
        end
        "txn_drops": begin
          gz_test_txn_drops test = new(vif);
          return test;
        end
        "txn_drops_dir": begin
          gz_test_txn_drops_dir test = new(vif);
          return test;
        end
        "txn_drops_ring": begin
          gz_test_txn_drops_ring test = new(vif);
          return test;
        end
        "txn_sameset": begin
          gz_test_txn_sameset test = new(vif);
          return test;
        end
        "txn_drain": begin
          gz_test_txn_drain test = new(vif);
          return test;
        end
        "txn_ovf_idle": begin
          gz_test_txn_ovf_idle test = new(vif);
          return test;
        end
        "txn_matcher": begin
          gz_test_txn_matcher test = new(vif);
          return test;
        end
        "txn_late_order": begin
          gz_test_txn_late_order test = new(vif);
          return test;
        end
        "trace_en_after_resp": begin
          gz_test_trace_order test = new(vif, "trace_en_after_resp", "after_responses");
          return test;
        end
        "trace_en_bursts_out": begin
          gz_test_trace_order test = new(vif, "trace_en_bursts_out", "bursts_out");
          return test;
        end
        "trace_clr_then_en": begin
          gz_test_trace_order test = new(vif, "trace_clr_then_en", "clear_first");
          return test;
        end
        "trace_clr_race": begin
          gz_test_trace_clr_race test = new(vif);
          return test;
        end
        "trace_clr_disabled": begin
          gz_test_trace_rules test = new(vif, "trace_clr_disabled", "clear_disabled");
          return test;
        end
        "trace_enable_again": begin
          gz_test_trace_rules test = new(vif, "trace_enable_again", "enable_again");
          return test;
        end
        "trace_base_busy": begin
          gz_test_trace_rules test = new(vif, "trace_base_busy", "base_busy");
          return test;
        end
        "trace_rdptr_gap": begin
          gz_test_trace_rules test = new(vif, "trace_rdptr_gap", "rdptr");
          return test;
        end
        "trace_err_disabled": begin
          gz_test_trace_order test = new(vif, "trace_err_disabled", "disabled");
          return test;
        end
        "trace_err_stop": begin
          gz_test_trace_err_stop test = new(vif);
          return test;
        end
        "stream_random": begin
          gz_test_stream_random test = new(vif);
          return test;
        end
        "stream_throughput": begin
          gz_test_stream_throughput test = new(vif);
          return test;
        end
        "stream_dest": begin
          gz_test_stream_dest test = new(vif);
          return test;
        end
        "stream_switch": begin
          gz_test_stream_switch test = new(vif);
          return test;
        end
        "stream_reset": begin
          gz_test_stream_reset test = new(vif);
          return test;
        end
        "stream_drops": begin
          gz_test_stream_drops test = new(vif);
          return test;
        end
        "trace_wmark": begin
          gz_test_trace_wmark test = new(vif);
          return test;
        end
        "evt_pop": begin
          gz_test_evt_pop test = new(vif);
          return test;
        end
        "evt_pop_empty": begin
          gz_test_evt_pop_empty test = new(vif);
          return test;
        end
        "sweep_table": begin
          gz_test_sweep_table test = new(vif);
          return test;
        end
        "trace_restart_flight": begin
          gz_test_trace_restart test = new(vif, "trace_restart_flight", "in_flight");
          return test;
        end
        "trace_restart_wmark": begin
          gz_test_trace_restart test = new(vif, "trace_restart_wmark", "new_buffer");
          return test;
        end
        "reset_apb": begin
          gz_test_reset_apb test = new(vif);
          return test;
        end
        default: return null;
      endcase
    endfunction
  endclass
endpackage
