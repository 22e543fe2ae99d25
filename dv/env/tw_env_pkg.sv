// Bus models and the stream checker of the top-level testbenches.
package tw_env_pkg;

  typedef struct {
    logic [63:0] data;
    logic last;
    longint unsigned cycle;
  } tw_axis_word_t;

  `include "tw_apb_bfm.sv"
  `include "tw_axis_sink.sv"
  `include "tw_frame.sv"
  `include "tw_stream_checker.sv"

endpackage
