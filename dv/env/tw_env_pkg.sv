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

  // BENCH SELECTION
  // A test module runs when +BENCH names it, or when the run names no bench
  // and it is the default of its build. A build that holds one bench makes
  // it its own default, so its runs need no plusarg.
  function automatic bit bench_selected(string bench, string default_bench);
    string chosen = default_bench;
    void'($value$plusargs("BENCH=%s", chosen));
    return chosen == bench;
  endfunction

endpackage
