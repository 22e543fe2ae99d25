// One hit the reference model expects on the stream.
class tw_exp_hit;
  int epoch;
  longint cycle;  // cycle e the hit is reported in
  int channel;
  int edge_type;  // 0 LEAD, 1 TRAIL, 2 TOT
  bit raw;
  bit enc_err;
  bit tot_ovf;
  int fine;
  int fine_tol;
  int width;
  int width_tol;  // on the trailing code in the low bits of a raw width
  bit late;  // late-corrected, may follow a later edge of its channel
  bit may_lose;  // the test allows this hit to be counted lost instead
  bit matched;
  bit triggered;  // readout mode of its cycle was TRIGGERED, it leaves only in events
  string note;  // perturbations of the delay line

  function longint frame();
    return cycle / 4096;
  endfunction

  function int coarse();
    return int'(cycle % 4096);
  endfunction

  function string describe();
    return $sformatf(
        "ch %0d %s cycle %0d (frame %0d coarse %0d) fine %0d%s width %0h%s%s%s",
        channel,
        edge_type == 0 ? "LEAD" : edge_type == 1 ? "TRAIL" : "TOT",
        cycle,
        frame(),
        coarse(),
        fine,
        fine_tol != 0 ? $sformatf(
            "+-%0d", fine_tol
        ) : "",
        width,
        tot_ovf ? " TOT_OVF" : "",
        late ? " late" : "",
        note
    );
  endfunction
endclass
