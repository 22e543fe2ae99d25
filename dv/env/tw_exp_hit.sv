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
  bit walk;  // MODE.walk of its cycle, carried in the record
  int walk_bank;  // MODE.walk_bank of its cycle

  // CONVERSION
  // The model emits every hit with its raw code. A calibrated expectation is
  // filled in before the check, once the table history is known.
  real tau_ps;  // true edge time after the start of its cycle
  real trail_tau_ps;  // the same for the trailing edge of a TOT hit
  bit raw_kept;  // raw fields below hold the emitted values
  int raw_fine;
  int raw_fine_tol;
  int raw_width;
  int raw_width_tol;
  bit has_alt;  // a second conversion is also correct (lookup near a swap)
  bit alt_raw;
  int alt_fine;
  int alt_fine_tol;
  int alt_width;
  int alt_width_tol;
  bit used_alt;  // matched by the second conversion
  int table_epoch;  // table history entry of the first conversion
  int alt_epoch;
  bit width_linear;  // width compared within width_tol as one number
  logic [63:0] got_word;  // the word that matched, with any walk correction undone
  logic [63:0] got_sent;  // the same as sent
  int walk_c;  // correction the received width called for

  // RECORD AND CLUSTERING
  bit emitted;  // its record is complete
  int list_index;  // position in the model's list of hits
  longint done_seen;  // snapshot that completed the record
  longint end_cycle;  // TOT: cycle e of the falling edge, or of the overflow
  longint end_seen;  // TOT: the snapshot that ended the pulse
  longint lead_seen;  // snapshot cycle s of its leading edge
  bit cluster_part;  // the leading edge took part in clustering
  int cluster = -1;  // index of its cluster of two or more edges in the model's list
  bit absorbed;  // member of a cluster the stream showed formed
  bit sent_as_hit;  // received as a hit word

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
