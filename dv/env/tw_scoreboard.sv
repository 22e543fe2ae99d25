// Compares received frames with the hits the reference model expects.
class tw_scoreboard;

  tw_ref_model model;
  tw_stream_checker stream;
  int errors;
  int max_reports = 20;
  bit expect_no_loss;

  // RESULTS
  int received;
  int matched;
  int unexpected;
  int missing;
  int missing_of[];
  int trailer_lost;
  int unchecked;  // expected hits in frames not received

  local tw_exp_hit by_frame[longint][$];
  local int reports;

  function new(tw_ref_model model, tw_stream_checker stream);
    this.model  = model;
    this.stream = stream;
    missing_of  = new[model.num_channels];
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

  local function bit fits(tw_exp_hit hit, logic [63:0] word);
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
    int difference = int'(word[35:24]) - (hit.used_alt ? hit.alt_fine : hit.fine);
    return difference < 0 ? -difference : difference;
  endfunction

  function string describe_word(logic [63:0] word);
    return $sformatf(
        "ch %0d edge %0d flags %b coarse %0d fine %0d width %0h",
        word[61:56],
        word[55:54],
        word[53:51],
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
      if (hit.epoch < first_epoch || hit.epoch > last_epoch) continue;
      hit.matched = 1'b0;
      model.resolve_conversion(hit);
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
        best.matched = 1'b1;
        best.got_word = word;
        matched++;
        if (!best.late) begin
          if (last_coarse.exists(order_key) && int'(word[47:36]) < last_coarse[order_key]) begin
            report($sformatf(
                   "frame %0d: hit out of time order: %s", frame.number, describe_word(word)));
          end
          last_coarse[order_key] = int'(word[47:36]);
        end
      end
    end

    // MISSING HITS
    foreach (model.hits[i]) begin
      tw_exp_hit hit = model.hits[i];
      if (hit.epoch < first_epoch || hit.epoch > last_epoch || hit.matched) continue;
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
      if (lost_in_epoch[epoch] != missing_in_epoch[epoch]) begin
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

endclass
