// Port-level checks of the delay-line activity flags and a model of the clock-gating state.
package tw_power_pkg;

  import tw_model_pkg::*;

  typedef enum byte {
    EITHER,
    MUST_OPEN,
    MUST_GATE
  } tw_gate_expect_e;

  `include "tw_power_model.sv"

endpackage
