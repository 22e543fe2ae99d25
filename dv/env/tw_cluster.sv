// One cluster of neighbouring channels as the reference model forms it.
class tw_cluster;

  // VERDICT OF THE SLOT RULES
  localparam int MUST_FORM = 0;
  localparam int MUST_MISS = 1;
  localparam int EITHER = 2;

  // OUTCOME SEEN ON THE STREAM
  localparam int UNSEEN = 0;  // no word and no member hit received
  localparam int FORMED = 1;
  localparam int MISSED = 2;

  int epoch;
  int index;  // position in the model's list, which is in close order
  int group;
  int first;  // lowest member channel
  int size;
  longint e0;
  longint closed;  // the cycle after which it closed
  bit tot;
  bit triggered;
  tw_exp_hit members[$];  // member i on channel first + i
  tw_exp_hit member_at[int];  // by channel while the cluster is open

  int verdict;
  int outcome;
  int copies;  // cluster words received for it, one a frame or event
  logic [63:0] word;  // the first of them
  int mask;  // arrived members as that word shows them

  // Last member's pulse in TOT mode: the cycle e of its end, and the snapshot that showed it
  function longint pulse_end();
    longint last = closed;
    foreach (members[i]) if (members[i].end_cycle > last) last = members[i].end_cycle;
    return last;
  endfunction

  function longint pulse_end_seen();
    longint last = closed;
    foreach (members[i]) if (members[i].end_seen > last) last = members[i].end_seen;
    return last;
  endfunction

  function longint last_edge();
    longint last = e0;
    foreach (members[i]) if (members[i].cycle > last) last = members[i].cycle;
    return last;
  endfunction

  // Every member's hit is complete, so the cluster can be checked
  function bit complete();
    foreach (members[i]) if (!members[i].emitted) return 1'b0;
    return 1'b1;
  endfunction

  function string describe();
    string text = $sformatf("cluster ch %0d size %0d e0 %0d closed after %0d", first, size, e0, closed);
    foreach (members[i]) text = {text, $sformatf(" [ch %0d cycle %0d fine %0d]", members[i].channel,
                                                  members[i].cycle, members[i].fine)};
    return text;
  endfunction

endclass
