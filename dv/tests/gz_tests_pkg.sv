// Tests of the Guzheng-ELA top level, one class per +test name.
package gz_tests_pkg;
  import gz_model_pkg::*;
  import gz_env_pkg::*;

  `include "gz_test_base.sv"
  `include "gz_test_tables.sv"
  `include "gz_test_ctrl.sv"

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
        default: return null;
      endcase
    endfunction
  endclass
endpackage
