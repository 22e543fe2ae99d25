// One trigger as the reference model tracks it, and its event once received.
class tw_trigger_event;
  int epoch;
  longint number;  // event number, counted over every trigger since reset
  longint cycle;  // stamp t: the pin's rising cycle, or a coincidence's cycle plus D_COINC
  bit triggered;  // readout mode in force during that cycle
  bit internal;  // made by a coincidence, alone or with a pin edge

  // WINDOW
  longint start;  // trigger cycle minus TRIG_LAT
  longint first;  // start after a cut, the origin of the coarse offsets
  longint stop;  // one past the last cycle matched, after a cut
  bit cut;

  // AS RECEIVED
  tw_frame received;
  longint trailer_count;  // the block's count when the trailer was accepted

  function string describe();
    return $sformatf(
        "event %0d (%strigger cycle %0d, window %0d to %0d%s)",
        number,
        internal ? "internal " : "",
        cycle,
        first,
        stop - 1,
        cut ? " CUT" : ""
    );
  endfunction
endclass
