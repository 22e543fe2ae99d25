// Cluster finder of the reference model and the slot rules that decide each cluster.
class tw_cluster_model;

  localparam int GROUP_SIZE = 8;
  localparam int SLOTS = 4;
  localparam int HOLD_CYCLES = 10;  // a slot is surely held this long after its close
  localparam int FREE_CYCLES = 64;  // and surely free this long after its close or pulse end
  localparam int FREE_MARGIN = 2;
  localparam int D_CLUSTER = 20;

  // FIFO RESIDENCE ESTIMATE
  // A record reaches its channel FIFO some cycles after the snapshot that
  // completes it and leaves once its decision is known and the arbiter has
  // served the group. The bounds are wide on purpose: they only decide where
  // a FIFO may hold two hits, which suspends the free bound.
  localparam int ENTER_EARLIEST = 6;
  localparam int READY_LATEST = 14;
  localparam int SERVE_LATEST = 20;

  int num_channels;
  int epoch;
  int errors;  // edges that came too late to be taken
  tw_cluster clusters[$];  // closed clusters of two or more edges, every epoch, in close order
  int singles;  // closed clusters of one edge in the epoch
  longint unsure_from[$];  // spans in which a group buffer may be full, in the epoch
  longint unsure_until[$];

  // FINDER STATE
  longint next_cycle;  // next cycle e to take
  local tw_exp_hit pending[longint][$];  // taking edges by cycle e, in snapshot order
  local tw_cluster open[$];
  local tw_cluster open_of[];  // open cluster of each member channel
  local int parent[int];  // sets joined in the cycle being taken

  function new(int num_channels);
    this.num_channels = num_channels;
    open_of = new[num_channels];
    epoch = -1;
  endfunction

  // Reset clears every open cluster, and no edge from before it is clustered after it
  function void reset(int epoch);
    this.epoch = epoch;
    next_cycle = 0;
    singles = 0;
    pending.delete();
    open.delete();
    foreach (open_of[channel]) open_of[channel] = null;
    unsure_from.delete();
    unsure_until.delete();
  endfunction

  function void add_unsure(longint from, longint to);
    unsure_from.push_back(from);
    unsure_until.push_back(to);
  endfunction

  // A leading edge that takes part, in the order snapshots showed it
  function void add_edge(tw_exp_hit hit);
    if (hit.cycle < next_cycle) begin
      errors++;
      $error("MODEL clustering edge of ch %0d cycle %0d arrived after cycle %0d was taken",
             hit.channel, hit.cycle, next_cycle - 1);
      return;
    end
    pending[hit.cycle].push_back(hit);
  endfunction

  function bit idle();
    return open.size() == 0;
  endfunction

  // Earliest cycle with taking edges, or the given limit when there is none before it
  function longint next_pending(longint limit);
    longint cycle;
    if (pending.first(cycle) && cycle < limit) return cycle;
    return limit;
  endfunction

  function bit neighbours(int low, logic [63:0] breaks);
    return low + 1 < num_channels && (low / GROUP_SIZE) == ((low + 1) / GROUP_SIZE) && !breaks[low];
  endfunction

  // FORMING
  // Takes the edges of cycle e. Free edges join along neighbours with each
  // other and with open clusters that have a member beside them, every
  // connected set is one open cluster, and clusters whose window has ended
  // close, as do all at a boundary where a setting becomes active.
  function void step(longint cycle, int window, logic [63:0] breaks, bit boundary_after);
    tw_exp_hit free[int];
    tw_cluster closing[$];

    if (pending.exists(cycle)) begin
      tw_exp_hit taking[$] = pending[cycle];
      bit taken[int];
      foreach (taking[i]) begin
        if (taken.exists(taking[i].channel)) continue;  // second edge of the channel in the cycle
        taken[taking[i].channel] = 1'b1;
        if (open_of[taking[i].channel] == null) free[taking[i].channel] = taking[i];
      end
      pending.delete(cycle);
    end

    // JOIN ALONG NEIGHBOURS
    // Nodes are the free channels and, from num_channels on, the open clusters.
    parent.delete();
    foreach (free[channel]) parent[channel] = channel;
    foreach (open[k]) parent[num_channels+k] = num_channels + k;
    foreach (free[channel]) begin
      for (int side = -1; side <= 1; side += 2) begin
        int other = channel + side;
        int low = side < 0 ? other : channel;
        if (other < 0 || other >= num_channels || !neighbours(low, breaks)) continue;
        if (free.exists(other)) unite(channel, other);
        else if (open_of[other] != null) unite(channel, num_channels + index_of(open_of[other]));
      end
    end

    // ONE OPEN CLUSTER A CONNECTED SET
    begin
      tw_cluster made[int];
      tw_cluster kept[$];
      foreach (open[k]) begin
        tw_cluster source = open[k];
        int root = find(num_channels + k);
        bit joined = 1'b0;
        foreach (free[channel]) if (find(channel) == root) joined = 1'b1;
        if (!joined) begin
          kept.push_back(source);
        end else if (!made.exists(root)) begin
          made[root] = source;
        end else begin
          tw_cluster target = made[root];
          if (source.e0 < target.e0) target.e0 = source.e0;
          foreach (source.member_at[channel]) target.member_at[channel] = source.member_at[channel];
        end
      end
      foreach (free[channel]) begin
        int root = find(channel);
        if (!made.exists(root)) begin
          made[root] = new();
          made[root].epoch = epoch;
          made[root].e0 = cycle;
          made[root].group = channel / GROUP_SIZE;
        end
        made[root].member_at[channel] = free[channel];
      end
      open = kept;
      foreach (made[root]) begin
        tw_cluster cluster = made[root];
        open.push_back(cluster);
        foreach (cluster.member_at[channel]) open_of[channel] = cluster;
      end
    end

    // CLOSE
    begin
      tw_cluster still[$];
      foreach (open[k]) begin
        if (boundary_after || cycle >= open[k].e0 + longint'(window)) closing.push_back(open[k]);
        else still.push_back(open[k]);
      end
      open = still;
    end
    foreach (closing[k]) begin
      tw_cluster cluster = closing[k];
      int low = num_channels;
      foreach (cluster.member_at[channel]) if (channel < low) low = channel;
      cluster.first = low;
    end

    // Clusters closing together take the slots in order of their first channel
    for (int k = 1; k < closing.size(); k++) begin
      for (int j = k; j > 0 && closing[j].first < closing[j-1].first; j--) begin
        tw_cluster swap = closing[j];
        closing[j] = closing[j-1];
        closing[j-1] = swap;
      end
    end
    foreach (closing[k]) close(closing[k], cycle);
  endfunction

  local function void close(tw_cluster cluster, longint cycle);
    cluster.closed = cycle;
    cluster.size = cluster.member_at.num();
    foreach (cluster.member_at[channel]) open_of[channel] = null;
    if (cluster.size < 2) begin
      singles++;
      return;
    end
    for (int channel = cluster.first; channel < cluster.first + cluster.size; channel++) begin
      if (!cluster.member_at.exists(channel)) begin
        errors++;
        $error("MODEL cluster from ch %0d has no member on ch %0d", cluster.first, channel);
        continue;
      end
      cluster.member_at[channel].cluster = clusters.size();
      cluster.members.push_back(cluster.member_at[channel]);
    end
    cluster.index = clusters.size();
    cluster.tot = cluster.members[0].edge_type == 2;
    cluster.triggered = cluster.members[0].triggered;
    cluster.member_at.delete();
    clusters.push_back(cluster);
  endfunction

  local function int index_of(tw_cluster cluster);
    foreach (open[k]) if (open[k] == cluster) return k;
    return -1;
  endfunction

  local function int find(int node);
    while (parent[node] != node) node = parent[node];
    return node;
  endfunction

  local function void unite(int first, int second);
    int a = find(first);
    int b = find(second);
    if (a != b) parent[b] = a;
  endfunction

  // SLOT RULES
  // Spans of one group in which some channel FIFO may hold two hits, or its
  // buffer may be full, from every hit of the epoch
  function void busy_spans(tw_exp_hit hits[$], int epoch, int group,
                           output longint from[$], output longint to[$]);
    longint leave_last[int];
    from.delete();
    to.delete();
    foreach (hits[i]) begin
      tw_exp_hit hit = hits[i];
      longint enter;
      longint leave;
      if (hit.epoch != epoch || hit.channel / GROUP_SIZE != group || !hit.emitted) continue;
      enter = hit.done_seen + ENTER_EARLIEST;
      leave = hit.done_seen + READY_LATEST;
      if (hit.cluster_part && hit.lead_seen + D_CLUSTER + 1 > leave) leave = hit.lead_seen + D_CLUSTER + 1;
      leave += SERVE_LATEST;
      if (leave_last.exists(hit.channel)) begin
        if (enter < leave_last[hit.channel]) begin
          from.push_back(enter);
          to.push_back(leave_last[hit.channel]);
        end
        if (leave < leave_last[hit.channel] + 2) leave = leave_last[hit.channel] + 2;
      end
      leave_last[hit.channel] = leave;
    end
    foreach (unsure_from[i]) begin
      from.push_back(unsure_from[i]);
      to.push_back(unsure_until[i]);
    end
  endfunction

  // The cycle from which the slot of a formed cluster is surely free
  function longint free_from(tw_cluster cluster, longint from[$], longint to[$]);
    longint start = cluster.closed;
    longint bound;
    bit moved;
    if (cluster.tot && cluster.pulse_end_seen() > start) start = cluster.pulse_end_seen();
    bound = start + FREE_CYCLES + FREE_MARGIN;
    do begin
      moved = 1'b0;
      foreach (from[i]) begin
        if (from[i] <= bound && to[i] > cluster.closed && to[i] + FREE_CYCLES > bound) begin
          bound = to[i] + FREE_CYCLES + FREE_MARGIN;
          moved = 1'b1;
        end
      end
    end while (moved);
    return bound;
  endfunction

  // Decides every cluster of an epoch in close order, from the outcomes
  // seen for the clusters before it. An outcome not seen counts as formed
  // where the cluster had to be formed, as possibly formed where either was
  // right, and as missed where it had to be missed.
  function void judge(tw_exp_hit hits[$], int epoch);
    int groups = (num_channels + GROUP_SIZE - 1) / GROUP_SIZE;
    for (int group = 0; group < groups; group++) begin
      longint from[$];
      longint to[$];
      tw_cluster earlier[$];
      longint free_at[$];
      busy_spans(hits, epoch, group, from, to);
      foreach (clusters[j]) begin
        tw_cluster cluster = clusters[j];
        int surely = 0;
        int maybe = 0;
        if (cluster.epoch != epoch || cluster.group != group) continue;
        foreach (earlier[k]) begin
          tw_cluster other = earlier[k];
          bit formed_surely = other.outcome == tw_cluster::FORMED ||
              (other.outcome == tw_cluster::UNSEEN && other.verdict == tw_cluster::MUST_FORM);
          bit formed_maybe = formed_surely ||
              (other.outcome == tw_cluster::UNSEEN && other.verdict == tw_cluster::EITHER);
          bit held_surely = cluster.closed <= other.closed + HOLD_CYCLES ||
              (other.tot && cluster.closed < other.pulse_end());
          if (formed_surely && held_surely) surely++;
          if (formed_maybe && cluster.closed < free_at[k]) maybe++;
        end
        if (surely >= SLOTS) cluster.verdict = tw_cluster::MUST_MISS;
        else if (maybe < SLOTS) cluster.verdict = tw_cluster::MUST_FORM;
        else cluster.verdict = tw_cluster::EITHER;
        earlier.push_back(cluster);
        free_at.push_back(free_from(cluster, from, to));
      end
    end
  endfunction

endclass
