// Tests of the trace funnel top level, one class per group of +test names.
package gz_funnel_tests_pkg;
  import gz_funnel_model_pkg::*;
  import gz_funnel_env_pkg::*;

  `include "gz_funnel_test_base.sv"
  `include "gz_funnel_test_traffic.sv"
  `include "gz_funnel_test_trigger.sv"
  `include "gz_funnel_test_rate.sv"
  `include "gz_funnel_test_reset.sv"
  `include "gz_funnel_test_regs.sv"
  `include "gz_funnel_test_review.sv"
  `include "gz_funnel_test_cover.sv"

  class fun_test_factory;
    static function fun_test create(string name, virtual gz_funnel_if vif, int inputs, int entries);
      if (name inside {"top_smoke", "top_random", "top_bursts", "top_one_input", "top_enables",
                       "top_circular_wrap", "top_fifo", "top_post_zero", "top_post_max",
                       "top_post_random", "top_arm_disarm"}) begin
        fun_test_traffic test = new(name, vif, inputs, entries);
        return test;
      end
      if (name inside {"top_trig_random", "top_trig_all", "top_trig_storm", "top_halt_pulse",
                       "top_latency"}) begin
        fun_test_trigger test = new(name, vif, inputs, entries);
        return test;
      end
      if (name inside {"top_all_busy", "top_fetch_rate"}) begin
        fun_test_rate test = new(name, vif, inputs, entries);
        return test;
      end
      if (name inside {"top_reset_capture", "top_trig_reset"}) begin
        fun_test_reset test = new(name, vif, inputs, entries);
        return test;
      end
      if (name == "top_regs") begin
        fun_test_regs test = new(name, vif, inputs, entries);
        return test;
      end
      if (name inside {"top_every_source", "top_full_stop_pop"}) begin
        fun_test_cover test = new(name, vif, inputs, entries);
        return test;
      end
      if (name.substr(0, 11) == "top_review_f") begin
        fun_test_review test = new(name, vif, inputs, entries);
        return test;
      end
      return null;
    endfunction
  endclass
endpackage
