// Tests of the Guzheng-LAT top level, one class per +test name.
package gz_lat_tests_pkg;
  import gz_lat_regmap_pkg::*;
  import gz_lat_model_pkg::*;
  import gz_lat_env_pkg::*;

  `include "gz_lat_test_base.sv"
  `include "gz_lat_test_traffic.sv"
  `include "gz_lat_test_directed.sv"
  `include "gz_lat_test_review.sv"
  `include "gz_lat_test_model.sv"
  `include "gz_lat_test_cover.sv"

  class lat_test_factory;
    static function lat_test create(string name, virtual gz_lat_if vif);
      if (name inside {"top_regs"}) begin
        lat_test_regs test = new(name, vif);
        return test;
      end
      if (name inside {"top_reset_first"}) begin
        lat_test_reset_first test = new(name, vif);
        return test;
      end
      if (name inside {"top_throughput"}) begin
        lat_test_throughput test = new(name, vif);
        return test;
      end
      if (name inside {"top_trigger"}) begin
        lat_test_trigger test = new(name, vif);
        return test;
      end
      if (name inside {"top_clear_inflight"}) begin
        lat_test_clear_inflight test = new(name, vif);
        return test;
      end
      if (name.substr(0, 9) == "top_model_") begin
        lat_test_model test = new(name, vif);
        return test;
      end
      if (name.substr(0, 9) == "top_cover_") begin
        lat_test_cover test = new(name, vif);
        return test;
      end
      if (name.substr(0, 11) == "top_review_l") begin
        lat_test_review test = new(name, vif);
        return test;
      end
      if (name inside {"top_smoke", "top_random", "top_both_channels", "top_fast_reuse",
                       "top_out_of_order", "top_settle", "top_duplicates", "top_errors_retries",
                       "top_timeouts", "top_timeouts_small", "top_full_table", "top_backpressure",
                       "top_evt_pop", "top_slot_reads", "top_clear_traffic", "top_halt_traffic",
                       "top_arm_disarm", "top_reset_traffic", "top_trigger_exact"}) begin
        lat_test_traffic test = new(name, vif);
        return test;
      end
      return null;
    endfunction
  endclass
endpackage
