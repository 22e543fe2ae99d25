// Compares received frames with the hits the reference model expects.
class tw_scoreboard;

  tw_ref_model model;
  tw_stream_checker stream;
  int errors;
  int max_reports = 20;
  localparam longint EVENT_STAMP_SPAN = 2 ** 20;
  bit expect_no_loss;
  bit mixed_loss;  // losses of one readout mode may be reported in trailers of the other

  // RESULTS
  int received;
  int matched;
  int unexpected;
  int missing;
  int missing_of[];
  int trailer_lost;
  int unchecked;  // expected hits in frames not received

  // EVENT RESULTS
  int events_checked;
  int event_words;
  int event_matched;
  int event_unexpected;
  int event_missing;  // pairs of a hit and an event it belongs in
  int event_lost;  // lost counts of the event trailers
  int missing_pairs_of[];  // last epoch, per channel
  int missing_hits_of[];  // the same, each hit once
  int unmatched_of[];  // hits in no received window, last epoch
  tw_trigger_event dropped[$];  // triggers of triggered mode with no event received

  // CLUSTER RESULTS
  int cluster_words;
  int cluster_unexpected;
  int cluster_copies;  // cluster words matched, one for each frame or event
  int clusters_formed;  // last epoch, by outcome and verdict
  int clusters_missed;
  int clusters_unseen[3];  // by verdict: MUST_FORM, MUST_MISS, EITHER
  int clusters_either;  // formed or missed where either was right
  int clusters_must_miss;  // missed where they had to be
  local int event_clusters[int][$];  // clusters matched in each received event, by frame index
  local tw_cluster clusters[$];  // the model's clusters, none while it has no cluster finder

  local tw_exp_hit by_frame[longint][$];
  local int reports;

  function new(tw_ref_model model, tw_stream_checker stream);
    this.model = model;
    this.stream = stream;
    missing_of = new[model.num_channels];
    missing_pairs_of = new[model.num_channels];
    missing_hits_of = new[model.num_channels];
    unmatched_of = new[model.num_channels];
  endfunction

  function void report(string text);
    errors++;
    if (reports < max_reports) $error("SCOREBOARD %s", text);
    else if (reports == max_reports) $error("SCOREBOARD further reports suppressed");
    reports++;
  endfunction

  local function longint key(int epoch, longint frame, int channel);
    return (longint'(epoch) << 52) | (frame << 6) | longint'(channel);
  endfunction

  // WALK CORRECTION
  // A calibrated TOT hit whose record carried the walk bit leaves with WALK
  // set and its time moved back by the correction c of its width, read from
  // the bank it carried as that bank stood in its cycle. The received word's
  // coarse and fine are taken back by c, so that the rest of the check
  // compares uncorrected fields. The width leaves unchanged, and is checked
  // against its own expectation, so c of the received width is the model's c.
  function bit restore(tw_exp_hit hit, logic [63:0] word, output logic [63:0] plain);
    bit expect_walk = hit.walk && hit.edge_type == 2 && !hit.tot_ovf && !word[53];
    int c;
    int coarse;
    int fine;
    plain = word;
    if (word[48]) return 1'b0;
    if (!expect_walk) return word[50:49] == 2'b00;
    if (!word[50]) return 1'b0;
    c = model.walk.correction(hit.epoch, hit.walk_bank, hit.channel, longint'(word[23:0]), hit.cycle);
    if (!tw_walk_model::restore_time(int'(word[47:36]), int'(word[35:24]), word[49], c, coarse, fine)) begin
      return 1'b0;
    end
    if (coarse >= tw_walk_model::COARSE_SPAN) return 1'b0;
    plain[47:36] = 12'(coarse);
    plain[35:24] = 12'(fine);
    plain[50:49] = 2'b00;
    hit.walk_c = c;
    return 1'b1;
  endfunction

  local function bit fits(tw_exp_hit hit, logic [63:0] word);
    logic [63:0] plain;
    if (hit.matched) return 1'b0;
    if (int'(word[61:56]) != hit.channel || int'(word[55:54]) != hit.edge_type) return 1'b0;
    if (word[52] != hit.enc_err || word[51] != hit.tot_ovf) return 1'b0;
    if (!restore(hit, word, plain)) return 1'b0;
    return fits_plain(hit, plain);
  endfunction

  // The same for a word with any correction undone
  local function bit fits_plain(tw_exp_hit hit, logic [63:0] word);
    if (hit.matched) return 1'b0;
    if (int'(word[61:56]) != hit.channel || int'(word[55:54]) != hit.edge_type) return 1'b0;
    if (word[52] != hit.enc_err || word[51] != hit.tot_ovf) return 1'b0;
    if (int'(word[47:36]) != hit.coarse()) return 1'b0;
    if (fits_conversion(hit, word, hit.raw, hit.fine, hit.fine_tol, hit.width, hit.width_tol)) begin
      hit.used_alt = 1'b0;
      return 1'b1;
    end
    if (hit.has_alt && fits_conversion(
            hit, word, hit.alt_raw, hit.alt_fine, hit.alt_fine_tol, hit.alt_width, hit.alt_width_tol
        )) begin
      hit.used_alt = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  local function bit fits_conversion(tw_exp_hit hit, logic [63:0] word, bit raw, int fine_value,
                                     int fine_tol, int width_value, int width_tol);
    int fine = int'(word[35:24]);
    int width = int'(word[23:0]);
    if (word[53] != raw) return 1'b0;
    if (fine < fine_value - fine_tol || fine > fine_value + fine_tol) return 1'b0;
    if (hit.tot_ovf || (width_tol == 0 && !(!raw && hit.width_linear))) return width == width_value;
    if (!raw && hit.width_linear) return width >= width_value - width_tol && width <= width_value + width_tol;
    return width[23:12] == width_value[23:12] && width[11:0] >= width_value[11:0] - width_tol &&
        width[11:0] <= width_value[11:0] + width_tol;
  endfunction

  local function int distance(tw_exp_hit hit, logic [63:0] word);
    logic [63:0] plain;
    int difference;
    void'(restore(hit, word, plain));
    difference = int'(plain[35:24]) - (hit.used_alt ? hit.alt_fine : hit.fine);
    return difference < 0 ? -difference : difference;
  endfunction

  function string describe_word(logic [63:0] word);
    return $sformatf(
        "ch %0d edge %0d flags %b coarse %0d fine %0d width %0h",
        word[61:56],
        word[55:54],
        word[53:49],
        word[47:36],
        word[35:24],
        word[23:0]
    );
  endfunction

  // Compares everything received in the given epochs; hits of frames that
  // were not received are left out and counted as unchecked
  function void check(int first_epoch, int last_epoch);
    longint last_frame[int];
    int lost_in_epoch[int];
    int missing_in_epoch[int];

    by_frame.delete();
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.epoch < first_epoch || hit.epoch > last_epoch || hit.triggered) continue;
      hit.matched = 1'b0;
      hit.sent_as_hit = 1'b0;
      model.resolve_conversion(hit);
    end
    match_frame_clusters(first_epoch, last_epoch);
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.epoch < first_epoch || hit.epoch > last_epoch || hit.triggered || hit.absorbed) continue;
      by_frame[key(hit.epoch, hit.frame(), hit.channel)].push_back(hit);
    end

    // MATCH RECEIVED HITS
    foreach (stream.frames[f]) begin
      tw_frame frame = stream.frames[f];
      int last_coarse[string];
      if (frame.epoch < first_epoch || frame.epoch > last_epoch || frame.is_event) continue;
      last_frame[frame.epoch] = longint'(frame.number);
      lost_in_epoch[frame.epoch] += frame.lost_count;
      foreach (frame.hits[h]) begin
        logic [63:0] word = frame.hits[h];
        tw_exp_hit best = null;
        longint frame_key = key(frame.epoch, longint'(frame.number), int'(word[61:56]));
        string order_key = $sformatf("%0d.%0d", word[61:56], word[55:54]);
        received++;
        if (by_frame.exists(frame_key)) begin
          for (int e = 0; e < by_frame[frame_key].size(); e++) begin
            tw_exp_hit hit = by_frame[frame_key][e];
            if (!fits(hit, word)) continue;
            if (best == null || distance(hit, word) < distance(best, word)) best = hit;
          end
        end
        if (best == null) begin
          unexpected++;
          report($sformatf(
                 "unexpected hit in frame %0d (epoch %0d): %s",
                 frame.number,
                 frame.epoch,
                 describe_word(
                     word
                 )
                 ));
          continue;
        end
        void'(fits(best, word));  // settles which conversion it used
        void'(restore(best, word, word));
        best.matched = 1'b1;
        best.sent_as_hit = 1'b1;
        best.got_word = word;
        best.got_sent = frame.hits[h];
        matched++;
        // Time order per channel and edge type. A late-corrected hit may
        // follow a later hit, but no other hit may follow it from before it.
        if (!best.late && last_coarse.exists(order_key) &&
            int'(word[47:36]) < last_coarse[order_key]) begin
          report($sformatf(
                 "frame %0d: hit out of time order: %s", frame.number, describe_word(word)));
        end
        if (!last_coarse.exists(order_key) || int'(word[47:36]) > last_coarse[order_key]) begin
          last_coarse[order_key] = int'(word[47:36]);
        end
      end
    end

    // MISSING HITS
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.epoch < first_epoch || hit.epoch > last_epoch || hit.matched) continue;
      if (hit.triggered) continue;
      if (!last_frame.exists(hit.epoch) || hit.frame() > last_frame[hit.epoch]) begin
        unchecked++;
        continue;
      end
      missing++;
      missing_in_epoch[hit.epoch]++;
      if (hit.epoch == last_epoch) missing_of[hit.channel]++;
      if (expect_no_loss && !hit.may_lose) report($sformatf("hit missing: %s", hit.describe()));
    end

    // LOSS ACCOUNTING
    foreach (lost_in_epoch[epoch]) begin
      if (!missing_in_epoch.exists(epoch)) missing_in_epoch[epoch] = 0;
      trailer_lost += lost_in_epoch[epoch];
      if (!mixed_loss && lost_in_epoch[epoch] != missing_in_epoch[epoch]) begin
        report($sformatf(
               "epoch %0d: trailers count %0d lost hits, %0d expected hits missing",
               epoch,
               lost_in_epoch[epoch],
               missing_in_epoch[epoch]
               ));
      end
    end
    $display(
        "SCOREBOARD expected %0d received %0d matched %0d unexpected %0d missing %0d lost %0d unchecked %0d",
        matched + missing + unchecked, received, matched, unexpected, missing, trailer_lost,
        unchecked);
  endfunction

  // EVENTS
  // An event's coarse field is the offset from the window start after any
  // cut, and the rest of the word is checked as in a frame.
  local function bit fits_event(tw_exp_hit hit, logic [63:0] word, longint start);
    logic [63:0] as_frame;
    if (hit.matched) return 1'b0;
    if (int'(word[61:56]) != hit.channel || int'(word[55:54]) != hit.edge_type) return 1'b0;
    if (!restore(hit, word, as_frame)) return 1'b0;
    if (longint'(as_frame[47:36]) != (hit.cycle - start) % EVENT_STAMP_SPAN) return 1'b0;
    as_frame[47:36] = 12'(hit.coarse());
    return fits_plain(hit, as_frame);
  endfunction

  // Gives each trigger the event received for it, without checking it
  function void link_events(int first_epoch, int last_epoch);
    tw_trigger_event by_key[longint];
    foreach (model.triggers[i]) begin
      tw_trigger_event trigger = model.triggers[i];
      if (trigger.epoch < first_epoch || trigger.epoch > last_epoch) continue;
      trigger.received = null;
      by_key[(longint'(trigger.epoch)<<44)|trigger.number] = trigger;
    end
    foreach (stream.frames[f]) begin
      tw_frame frame = stream.frames[f];
      longint  event_key = (longint'(frame.epoch) << 44) | longint'(frame.number);
      if (!frame.is_event || !by_key.exists(event_key)) continue;
      if (by_key[event_key].received == null) by_key[event_key].received = frame;
    end
  endfunction

  // Compares every received event with the windows of the model's triggers.
  // Triggers of triggered mode without an event are listed as dropped.
  function void check_events(int first_epoch, int last_epoch);
    tw_trigger_event by_key[longint];
    bit covered[int];
    bit missed[int];

    foreach (model.triggers[i]) begin
      tw_trigger_event trigger = model.triggers[i];
      if (trigger.epoch < first_epoch || trigger.epoch > last_epoch) continue;
      if (trigger.epoch == model.epoch) model.place_window(trigger);
      trigger.received = null;
      by_key[(longint'(trigger.epoch)<<44)|trigger.number] = trigger;
    end
    foreach (model.hits[i]) begin
      if (model.hits[i].triggered && model.hits[i].epoch >= first_epoch &&
          model.hits[i].epoch <= last_epoch) begin
        model.hits[i].sent_as_hit = 1'b0;
      end
    end
    match_event_clusters(first_epoch, last_epoch, by_key);
    dropped.delete();
    foreach (missing_pairs_of[channel]) begin
      missing_pairs_of[channel] = 0;
      missing_hits_of[channel]  = 0;
      unmatched_of[channel]     = 0;
    end

    foreach (stream.frames[f]) begin
      tw_frame frame = stream.frames[f];
      tw_trigger_event trigger;
      longint event_key = (longint'(frame.epoch) << 44) | longint'(frame.number);
      int candidates[$];
      bit used[];
      if (!frame.is_event || frame.epoch < first_epoch || frame.epoch > last_epoch) continue;
      if (!by_key.exists(event_key)) begin
        report($sformatf("event %0d (epoch %0d) has no trigger", frame.number, frame.epoch));
        continue;
      end
      trigger = by_key[event_key];
      if (trigger.received != null) begin
        report($sformatf("event %0d received twice", frame.number));
        continue;
      end
      trigger.received = frame;
      events_checked++;
      event_lost += frame.lost_count;

      // HEADER
      if (!trigger.triggered) begin
        report($sformatf("%s sent for a trigger taken in triggerless mode", trigger.describe()));
      end
      if (frame.trig_stamp !== 20'(trigger.cycle)) begin
        report($sformatf(
               "%s: header stamp %05h, expected %05h",
               trigger.describe(),
               frame.trig_stamp,
               20'(trigger.cycle)
               ));
      end
      if (frame.cut !== trigger.cut) begin
        report($sformatf("%s: header CUT %b", trigger.describe(), frame.cut));
      end

      // HIT WORDS
      foreach (model.hits[i]) begin
        tw_exp_hit hit = model.hits[i];
        if (hit.epoch != trigger.epoch || !hit.triggered || hit.absorbed) continue;
        if (hit.cycle >= trigger.first && hit.cycle < trigger.stop) candidates.push_back(i);
      end
      used = new[candidates.size()];
      foreach (frame.hits[w]) begin
        logic [63:0] word = frame.hits[w];
        int best = -1;
        event_words++;
        foreach (candidates[c]) begin
          tw_exp_hit hit = model.hits[candidates[c]];
          if (used[c] || !fits_event(hit, word, trigger.first)) continue;
          if (best < 0 || distance(hit, word) < distance(model.hits[candidates[best]], word)) begin
            best = c;
          end
        end
        if (best < 0) begin
          event_unexpected++;
          report($sformatf("unexpected hit in %s: %s", trigger.describe(), describe_word(word)));
          continue;
        end
        used[best] = 1'b1;
        model.hits[candidates[best]].sent_as_hit = 1'b1;
        event_matched++;
      end

      // HITS NOT SENT
      foreach (candidates[c]) begin
        tw_exp_hit hit = model.hits[candidates[c]];
        covered[candidates[c]] = 1'b1;
        if (used[c]) continue;
        // A member of a cluster that no event showed owed its hit word only
        // if the cluster was missed, which check_clusters decides
        if (hit.cluster >= 0 && hit.cluster < clusters.size()) begin
          if (clusters[hit.cluster].copies == 0) begin
            if (hit.epoch == last_epoch) missing_pairs_of[hit.channel]++;
            continue;
          end
        end
        event_missing++;
        if (hit.epoch == last_epoch) begin
          missing_pairs_of[hit.channel]++;
          missed[candidates[c]] = 1'b1;
        end
        if (expect_no_loss && !hit.may_lose) begin
          report($sformatf("hit missing from %s: %s", trigger.describe(), hit.describe()));
        end
      end
      begin
        int covered_now[$];
        int missed_now[$];
        account_event_clusters(f, trigger, last_epoch, covered_now, missed_now);
        foreach (covered_now[i]) covered[covered_now[i]] = 1'b1;
        foreach (missed_now[i]) missed[missed_now[i]] = 1'b1;
      end
    end

    // DROPPED TRIGGERS AND HITS IN NO WINDOW
    foreach (model.triggers[i]) begin
      tw_trigger_event trigger = model.triggers[i];
      if (trigger.epoch < first_epoch || trigger.epoch > last_epoch) continue;
      if (trigger.triggered && trigger.received == null) dropped.push_back(trigger);
    end
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.epoch != last_epoch || !hit.triggered) continue;
      if (!covered.exists(i)) unmatched_of[hit.channel]++;
      if (missed.exists(i)) missing_hits_of[hit.channel]++;
    end
    $display(
        "SCOREBOARD events %0d words %0d matched %0d unexpected %0d missing %0d lost %0d dropped triggers %0d",
        events_checked, event_words, event_matched, event_unexpected, event_missing, event_lost,
        dropped.size());
  endfunction

  // CLUSTERS
  // A cluster word is matched with the model's cluster of the same first
  // channel and size. Its mask says which members arrived, and every other
  // field must then be what those members give: flags ORed, the earliest
  // member's channel offset, coarse and fine, and in TOT mode the width sum.
  // A member of a matched cluster is absorbed, so its hit word is never
  // expected, and a member missing from the mask counts as a missing hit.
  localparam longint FRAME_CYCLES = 4096;
  localparam logic [63:0] CLUSTER_COARSE = 64'h0000_7FF8_0000_0000;  // bits 46:35
  localparam int SUM_MAX = 1023;

  function string describe_cluster_word(logic [63:0] word);
    return $sformatf(
        "first ch %0d size %0d earliest +%0d flags %b coarse %0d fine %0d mask %02h sum %0d",
        word[61:56],
        int'(word[55:53]) + 1,
        word[52:50],
        word[49:47],
        word[46:35],
        word[34:23],
        word[22:15],
        word[9:0]
    );
  endfunction

  // An arrived member may be the earliest: no other arrived member is surely
  // earlier. With a RAW member the earliest cycle wins, then the lowest channel.
  local function bit may_be_earliest(tw_exp_hit arrived[$], int index, bit any_raw);
    tw_exp_hit hit = arrived[index];
    foreach (arrived[j]) begin
      tw_exp_hit other = arrived[j];
      if (j == index || other.cycle > hit.cycle) continue;
      if (other.cycle < hit.cycle) return 1'b0;
      if (any_raw) begin
        if (other.channel < hit.channel) return 1'b0;
        continue;
      end
      if (other.fine + other.fine_tol < hit.fine - hit.fine_tol) return 1'b0;
      if (other.fine_tol == 0 && hit.fine_tol == 0 && other.fine == hit.fine &&
          other.channel < hit.channel) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // The word fits the cluster in a frame or window [first, stop), whose
  // start is the origin of the coarse field
  function bit fits_cluster(tw_cluster cluster, logic [63:0] word, longint first, longint stop);
    int mask = int'(word[22:15]);
    tw_exp_hit arrived[$];
    bit any_raw = 1'b0;
    bit any_err = 1'b0;
    bit any_ovf = 1'b0;
    longint sum_low = 0;
    longint sum_high = 0;
    longint low;
    longint high;
    if (word[63:62] != 2'b00 || int'(word[61:56]) != cluster.first) return 1'b0;
    if (int'(word[55:53]) != cluster.size - 1 || !cluster.complete()) return 1'b0;
    if (mask == 0 || (mask >> cluster.size) != 0 || word[14:10] != 5'd0) return 1'b0;
    foreach (cluster.members[i]) begin
      tw_exp_hit hit = cluster.members[i];
      if (!mask[i]) continue;
      arrived.push_back(hit);
      any_raw |= hit.raw;
      any_err |= hit.enc_err;
      any_ovf |= hit.tot_ovf;
      if (hit.tot_ovf) begin
        sum_low  += longint'(hit.width);
        sum_high += longint'(hit.width);
      end else begin
        sum_low  += longint'(hit.width - hit.width_tol);
        sum_high += longint'(hit.width + hit.width_tol);
      end
    end
    if (word[49] != any_raw || word[48] != any_err || word[47] != any_ovf) return 1'b0;
    low  = sum_low >>> 12;
    high = sum_high >>> 12;
    if (low > SUM_MAX) low = SUM_MAX;
    if (high > SUM_MAX) high = SUM_MAX;
    if (!cluster.tot) low = 0;
    if (!cluster.tot) high = 0;
    if (longint'(word[9:0]) < low || longint'(word[9:0]) > high) return 1'b0;
    foreach (arrived[i]) begin
      tw_exp_hit hit = arrived[i];
      int fine = int'(word[34:23]);
      if (!may_be_earliest(arrived, i, any_raw)) continue;
      if (hit.cycle < first || hit.cycle >= stop) continue;
      if (int'(word[52:50]) != hit.channel - cluster.first) continue;
      if (longint'(word[46:35]) != (hit.cycle - first) % EVENT_STAMP_SPAN) continue;
      if (fine < hit.fine - hit.fine_tol || fine > hit.fine + hit.fine_tol) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  local function void reset_cluster(tw_cluster cluster);
    cluster.outcome = tw_cluster::UNSEEN;
    cluster.copies = 0;
    foreach (cluster.members[i]) cluster.members[i].absorbed = 1'b0;
  endfunction

  // The first word of a cluster sets its mask, and every copy in a later
  // event must carry the same fields but the coarse offset
  local function void take_cluster(tw_cluster cluster, logic [63:0] word, string where);
    cluster_copies++;
    cluster.copies++;
    if (cluster.copies > 1) begin
      if (((word ^ cluster.word) & ~CLUSTER_COARSE) != 64'd0) begin
        report($sformatf("%s: cluster word %s differs from its copy %s", where,
                         describe_cluster_word(word), describe_cluster_word(cluster.word)));
      end
      return;
    end
    cluster.word = word;
    cluster.mask = int'(word[22:15]);
    cluster.outcome = tw_cluster::FORMED;
    foreach (cluster.members[i]) begin
      cluster.members[i].absorbed = 1'b1;
      if (cluster.mask[i]) cluster.members[i].matched = 1'b1;
    end
  endfunction

  local function void load_clusters();
    clusters.delete();
    if (model.clusters != null) clusters = model.clusters.clusters;
  endfunction

  local function void match_frame_clusters(int first_epoch, int last_epoch);
    int candidates[longint][$];
    load_clusters();
    foreach (clusters[c]) begin
      tw_cluster cluster = clusters[c];
      bit listed[longint];
      if (cluster.epoch < first_epoch || cluster.epoch > last_epoch || cluster.triggered) continue;
      reset_cluster(cluster);
      foreach (cluster.members[m]) begin
        longint frame_key = key(cluster.epoch, cluster.members[m].frame(), 0);
        if (listed.exists(frame_key)) continue;
        listed[frame_key] = 1'b1;
        candidates[frame_key].push_back(c);
      end
    end
    foreach (stream.frames[f]) begin
      tw_frame frame = stream.frames[f];
      longint frame_key = key(frame.epoch, longint'(frame.number), 0);
      longint start = longint'(frame.number) * FRAME_CYCLES;
      if (frame.epoch < first_epoch || frame.epoch > last_epoch || frame.is_event) continue;
      foreach (frame.clusters[w]) begin
        logic [63:0] word = frame.clusters[w];
        tw_cluster found = null;
        cluster_words++;
        if (candidates.exists(frame_key)) begin
          foreach (candidates[frame_key][i]) begin
            tw_cluster cluster = clusters[candidates[frame_key][i]];
            if (cluster.copies == 0 && fits_cluster(cluster, word, start, start + FRAME_CYCLES)) begin
              found = cluster;
              break;
            end
          end
        end
        if (found == null) begin
          cluster_unexpected++;
          report($sformatf("unexpected cluster word in frame %0d (epoch %0d): %s", frame.number,
                           frame.epoch, describe_cluster_word(word)));
          continue;
        end
        take_cluster(found, word, $sformatf("frame %0d", frame.number));
      end
    end
  endfunction

  local function void match_event_clusters(int first_epoch, int last_epoch,
                                           tw_trigger_event by_key[longint]);
    bit seen[longint];
    load_clusters();
    event_clusters.delete();
    foreach (clusters[c]) begin
      tw_cluster cluster = clusters[c];
      if (cluster.epoch >= first_epoch && cluster.epoch <= last_epoch && cluster.triggered) begin
        reset_cluster(cluster);
      end
    end
    foreach (stream.frames[f]) begin
      tw_frame frame = stream.frames[f];
      tw_trigger_event trigger;
      longint event_key = (longint'(frame.epoch) << 44) | longint'(frame.number);
      bit used[int];
      if (!frame.is_event || frame.epoch < first_epoch || frame.epoch > last_epoch) continue;
      if (!by_key.exists(event_key) || seen.exists(event_key)) continue;
      seen[event_key] = 1'b1;
      trigger = by_key[event_key];
      event_clusters[f] = {};
      foreach (frame.clusters[w]) begin
        logic [63:0] word = frame.clusters[w];
        int found = -1;
        cluster_words++;
        foreach (clusters[c]) begin
          tw_cluster cluster = clusters[c];
          if (cluster.epoch != trigger.epoch || !cluster.triggered || used.exists(c)) continue;
          if (cluster.e0 >= trigger.stop || cluster.closed < trigger.first) continue;
          if (fits_cluster(cluster, word, trigger.first, trigger.stop)) begin
            found = c;
            break;
          end
        end
        if (found < 0) begin
          cluster_unexpected++;
          event_unexpected++;
          report($sformatf("unexpected cluster word in %s: %s", trigger.describe(),
                           describe_cluster_word(word)));
          continue;
        end
        used[found] = 1'b1;
        event_clusters[f].push_back(found);
        take_cluster(clusters[found], word, trigger.describe());
      end
    end
  endfunction

  // Members of formed clusters in one received event. A cluster belongs to
  // the event whose window holds its earliest member. Members it lacks were
  // lost before they arrived, and a word missing from the event was lost
  // at a late close. Both count as missing from this event.
  local function void account_event_clusters(int f, tw_trigger_event trigger, int last_epoch,
                                             output int covered_now[$], output int missed_now[$]);
    bit here[int];
    covered_now.delete();
    missed_now.delete();
    if (event_clusters.exists(f)) foreach (event_clusters[f][i]) here[event_clusters[f][i]] = 1'b1;
    foreach (clusters[c]) begin
      tw_cluster cluster = clusters[c];
      int offset;
      tw_exp_hit earliest_member;
      longint earliest;
      if (cluster.epoch != trigger.epoch || !cluster.triggered || cluster.copies == 0) continue;
      offset = int'(cluster.word[52:50]);
      earliest_member = cluster.members[offset];
      earliest = earliest_member.cycle;
      if (earliest < trigger.first || earliest >= trigger.stop) continue;
      if (!here.exists(c) && expect_no_loss && !cluster.members[0].may_lose) begin
        report($sformatf("cluster word missing from %s: %s", trigger.describe(), cluster.describe()));
      end
      foreach (cluster.members[m]) begin
        tw_exp_hit hit = cluster.members[m];
        covered_now.push_back(hit.list_index);
        if (here.exists(c) && cluster.mask[m]) continue;
        event_missing++;
        if (hit.epoch == last_epoch) begin
          missing_pairs_of[hit.channel]++;
          missed_now.push_back(hit.list_index);
        end
        if (here.exists(c) && expect_no_loss && !hit.may_lose) begin
          report($sformatf("member missing from the cluster word in %s: %s", trigger.describe(),
                           hit.describe()));
        end
      end
    end
  endfunction

  // A cluster of triggered readout that no event showed, neither as a word
  // nor by a member's hit word. That is right only where the windows of the
  // received events hold no member that could have been sent: the earliest
  // for a cluster that had to be formed, any member for one that had to be
  // missed, and both where either was right.
  local function void check_unseen_event_cluster(tw_cluster cluster);
    bit as_word = 1'b0;
    bit as_hits = 1'b0;
    bit may_lose = 1'b0;
    bit any_raw = 1'b0;
    string where;
    foreach (cluster.members[i]) begin
      may_lose |= cluster.members[i].may_lose;
      any_raw  |= cluster.members[i].raw;
    end
    if (!expect_no_loss || may_lose || !cluster.complete()) return;
    foreach (model.triggers[t]) begin
      tw_trigger_event trigger = model.triggers[t];
      if (trigger.epoch != cluster.epoch || trigger.received == null) continue;
      foreach (cluster.members[i]) begin
        tw_exp_hit hit = cluster.members[i];
        if (hit.cycle < trigger.first || hit.cycle >= trigger.stop) continue;
        if (!as_hits) where = trigger.describe();
        as_hits = 1'b1;
        if (may_be_earliest(cluster.members, i, any_raw)) as_word = 1'b1;
      end
    end
    if ((cluster.verdict == tw_cluster::MUST_FORM && as_word) ||
        (cluster.verdict == tw_cluster::MUST_MISS && as_hits) ||
        (cluster.verdict == tw_cluster::EITHER && as_word && as_hits)) begin
      report($sformatf("neither the word nor the member hits of a cluster in %s: %s", where,
                       cluster.describe()));
    end
  endfunction

  // Outcome of every cluster after check and check_events: formed when its
  // word was received, missed when a member was received as a hit word.
  // The slot rules then decide, cluster by cluster, which outcomes were
  // allowed. The tallies are those of the last epoch.
  function void check_clusters(int first_epoch, int last_epoch);
    clusters_formed = 0;
    clusters_missed = 0;
    clusters_either = 0;
    clusters_must_miss = 0;
    foreach (clusters_unseen[i]) clusters_unseen[i] = 0;
    load_clusters();
    if (model.clusters != null && model.clusters.errors != 0) begin
      report($sformatf("the cluster finder met %0d inconsistencies", model.clusters.errors));
    end
    for (int epoch = first_epoch; epoch <= last_epoch; epoch++) begin
      foreach (clusters[c]) begin
        tw_cluster cluster = clusters[c];
        if (cluster.epoch != epoch || cluster.outcome != tw_cluster::UNSEEN) continue;
        foreach (cluster.members[m]) begin
          if (cluster.members[m].sent_as_hit) cluster.outcome = tw_cluster::MISSED;
        end
      end
      if (model.clusters != null) model.clusters.judge(model.hits, epoch);
      foreach (clusters[c]) begin
        tw_cluster cluster = clusters[c];
        if (cluster.epoch != epoch) continue;
        if (cluster.triggered && cluster.outcome == tw_cluster::UNSEEN) check_unseen_event_cluster(cluster);
        if (cluster.outcome == tw_cluster::FORMED && cluster.verdict == tw_cluster::MUST_MISS) begin
          report($sformatf("formed with every slot of group %0d held: %s", cluster.group,
                           cluster.describe()));
        end
        if (cluster.outcome == tw_cluster::MISSED && cluster.verdict == tw_cluster::MUST_FORM) begin
          report($sformatf("missed with a slot of group %0d free: %s", cluster.group,
                           cluster.describe()));
        end
        if (epoch != last_epoch) continue;
        case (cluster.outcome)
          tw_cluster::FORMED: clusters_formed++;
          tw_cluster::MISSED: clusters_missed++;
          default: clusters_unseen[cluster.verdict]++;
        endcase
        if (cluster.outcome != tw_cluster::UNSEEN && cluster.verdict == tw_cluster::EITHER)
          clusters_either++;
        if (cluster.outcome == tw_cluster::MISSED && cluster.verdict == tw_cluster::MUST_MISS)
          clusters_must_miss++;
      end
    end
    $display(
        "SCOREBOARD clusters formed %0d missed %0d unseen %0d (must form %0d, must miss %0d, either %0d) either way %0d words %0d copies %0d unexpected %0d",
        clusters_formed, clusters_missed,
        clusters_unseen[0] + clusters_unseen[1] + clusters_unseen[2], clusters_unseen[0],
        clusters_unseen[1], clusters_unseen[2], clusters_either, cluster_words, cluster_copies,
        cluster_unexpected);
  endfunction

  // Ranges of CLUSTER_COUNT and CLUSTER_MISSED read in a first access cycle.
  // A cluster whose last edge is at least 32 cycles before it is counted,
  // and one that closed after it is not.
  localparam longint COUNT_DELAY = 32;

  function void cluster_read_range(int epoch, longint from, longint access, output int formed_least,
                                   output int formed_most, output int missed_least,
                                   output int missed_most);
    formed_least = 0;
    formed_most = 0;
    missed_least = 0;
    missed_most = 0;
    load_clusters();
    foreach (clusters[c]) begin
      tw_cluster cluster = clusters[c];
      bit formed = cluster.outcome == tw_cluster::FORMED ||
          (cluster.outcome == tw_cluster::UNSEEN && cluster.verdict == tw_cluster::MUST_FORM);
      bit missed = cluster.outcome == tw_cluster::MISSED ||
          (cluster.outcome == tw_cluster::UNSEEN && cluster.verdict == tw_cluster::MUST_MISS);
      bit counted = cluster.last_edge() + COUNT_DELAY <= access;
      if (cluster.epoch != epoch || cluster.closed < from || cluster.closed > access) continue;
      if (!missed) formed_most++;
      if (!formed) missed_most++;
      if (counted && formed) formed_least++;
      if (counted && missed) missed_least++;
    end
  endfunction

  // Range of CLUSTER_COUNT and the sum with CLUSTER_MISSED for the clusters
  // of an epoch that closed from a cycle on, as check_clusters left them
  function void cluster_count_range(int epoch, longint from, output int formed_least,
                                    output int formed_most, output int total);
    formed_least = 0;
    formed_most = 0;
    total = 0;
    load_clusters();
    foreach (clusters[c]) begin
      tw_cluster cluster = clusters[c];
      if (cluster.epoch != epoch || cluster.closed < from) continue;
      total++;
      if (cluster.outcome == tw_cluster::FORMED ||
          (cluster.outcome == tw_cluster::UNSEEN && cluster.verdict == tw_cluster::MUST_FORM)) begin
        formed_least++;
        formed_most++;
      end else if (cluster.outcome == tw_cluster::UNSEEN && cluster.verdict == tw_cluster::EITHER) begin
        formed_most++;
      end
    end
  endfunction

endclass
