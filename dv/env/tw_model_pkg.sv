// Delay-line model, reference model, scoreboard and hit generators.
package tw_model_pkg;

  import tw_env_pkg::*;

  `include "tw_edge.sv"
  `include "tw_tdl_model.sv"
  `include "tw_cfg.sv"
  `include "tw_exp_hit.sv"
  `include "tw_trigger_event.sv"
  `include "tw_cal_model.sv"
  `include "tw_walk_model.sv"
  `include "tw_cluster.sv"
  `include "tw_cluster_model.sv"
  `include "tw_ref_model.sv"
  `include "tw_coinc_model.sv"
  `include "tw_scoreboard.sv"
  `include "tw_hit_gen.sv"

endpackage
