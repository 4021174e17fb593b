// End-to-end AXI reference model and scoreboard

// The model keeps its lists in blocking order within each callback.
/* verilator lint_off BLKSEQ */
package bn_ref_pkg;
  import bn_pkg::*;
  import bn_dv_pkg::*;

  localparam int unsigned NUM_IDS = 1 << AXI_ID_W;

  typedef enum int unsigned {
    EXPECT_NETWORK,
    EXPECT_DECERR,
    EXPECT_SLVERR
  } expect_e;

  // What the initiator port answers by itself
  class bn_ref_axi;
    addr_t       map_base;
    int unsigned mesh_x;
    int unsigned mesh_y;
    int unsigned mesh_z;

    function new(addr_t base, int unsigned x, int unsigned y, int unsigned z);
      map_base = base;
      mesh_x   = x;
      mesh_y   = y;
      mesh_z   = z;
    endfunction

    function bit mapped(addr_t addr);
      node_t n;
      n = node_t'(addr[SLICE_OFFSET_W+:NODE_W]);
      if (addr[AXI_ADDR_W-1:MAP_WINDOW_W] != map_base[AXI_ADDR_W-1:MAP_WINDOW_W]) return 1'b0;
      return 32'(n.x) < mesh_x && 32'(n.y) < mesh_y && 32'(n.z) < mesh_z;
    endfunction

    function int unsigned target(addr_t addr);
      return int'(addr[SLICE_OFFSET_W+:NODE_W]);
    endfunction

    // Classify a request; both errors at once allow either answer
    function expect_e classify(bn_axi_txn t, output bit either);
      bit unmapped;
      bit overlong;
      unmapped = !mapped(t.addr);
      overlong = t.len > 8'(MAX_BEATS - 1);
      either   = unmapped && overlong;
      if (unmapped) return EXPECT_DECERR;
      if (overlong) return EXPECT_SLVERR;
      return EXPECT_NETWORK;
    endfunction
  endclass

  // One initiator transaction and what became of it
  class bn_ref_rec;
    bn_axi_txn         txn;
    expect_e           kind;
    bit                either;
    int unsigned       target;
    bit                exposed;
    bit                dropped;
    bit                completed;
    bit                partial;
    int unsigned       issue_gen;
    int unsigned       pre_reset_gen;
    int unsigned       drop_gen;
    int unsigned       landed_after_gen;
    bit                landed_late;
    time               t_done;
    time               t_performed;
    bn_ref_rec         overtaken_by;
    bn_axi_txn         slice_match;
    data_t             r_data        [$];
    logic        [1:0] r_resp        [$];
  endclass

  class bn_ref_sb extends bn_axi_observer;
    bn_ref_axi       model;
    bn_ref_rec       wr_open           [NUM_NODES] [NUM_IDS] [$];
    bn_ref_rec       rd_open           [NUM_NODES] [NUM_IDS] [$];
    bn_ref_rec       wr_candidates     [NUM_NODES] [      $];
    int unsigned     newest_gen_done   [NUM_NODES];
    bit              check_late_writes;
    bn_axi_txn       rd_unclaimed      [NUM_NODES] [      $];
    data_t           shadow            [   addr_t];
    int unsigned     resets_active;
    int unsigned     reset_events;
    int unsigned     errors;
    string           first_error;
    int unsigned     max_error_prints;

    // Reset events, recovery exits and the writes a reset event found unperformed
    time             period;
    bit              own_recovery      [NUM_NODES / TILES_PER_TIER];
    int unsigned     tier_event        [NUM_NODES / TILES_PER_TIER];
    time             event_time        [int unsigned];
    time             event_release     [int unsigned];
    time             exit_times        [$];
    bn_ref_rec       exposed_writes    [$];
    int unsigned     late_allowed;
    int unsigned     late_faults;

    // Requests kept for a scenario that judges them itself
    bit              keep_accepted;
    bn_ref_rec       accepted          [$];

    // Counters for the summary
    int unsigned     reads_done;
    int unsigned     writes_done;
    int unsigned     decerr_seen;
    int unsigned     overlong_seen;
    int unsigned     slice_err_seen;
    int unsigned     aborted_seen;
    int unsigned     partial_seen;
    int unsigned     dropped_seen;
    int unsigned     slice_writes;
    int unsigned     slice_reads;
    longint unsigned read_latency_sum;
    longint unsigned write_latency_sum;

    function new(bn_ref_axi m);
      model = m;
      max_error_prints = 20;
      period = 2500;
      event_time[0] = 0;
    endfunction

    function longint unsigned cycle_of(time t);
      return longint'(t / period);
    endfunction

    function void error(string msg);
      if (errors == 0) first_error = msg;
      errors++;
      if (errors <= max_error_prints) begin
        $display("%0t SCOREBOARD ERROR: %s", $time, msg);
        $fflush();
      end
    endfunction

    function data_t shadow_word(addr_t word);
      if (shadow.exists(word)) return shadow[word];
      return init_word(word);
    endfunction

    function bit same_shape(bn_axi_txn a, bn_axi_txn b);
      return a.addr == b.addr && a.len == b.len && a.size == b.size && a.burst == b.burst;
    endfunction

    // Requests accepted at an initiator port
    virtual function void init_request(bn_axi_txn t);
      bn_ref_rec r;
      r = new();
      r.txn = t;
      r.kind = model.classify(t, r.either);
      r.target = model.target(t.addr);
      r.exposed = resets_active != 0 && !own_recovery[t.node/TILES_PER_TIER];
      r.issue_gen = reset_events;
      if (keep_accepted) accepted.push_back(r);
      if (t.write) begin
        wr_open[t.node][t.id].push_back(r);
        if (r.kind == EXPECT_NETWORK) wr_candidates[r.target].push_back(r);

        // A write accepted while a reset is active may be injected before its NI sees the event
        if (r.exposed && r.kind == EXPECT_NETWORK) begin
          r.pre_reset_gen = reset_events;
          exposed_writes.push_back(r);
        end
      end else begin
        rd_open[t.node][t.id].push_back(r);
      end
    endfunction

    // Error kinds answered by the initiator port itself
    function bit own_error_ok(bn_ref_rec r, logic [1:0] resp);
      if (r.kind == EXPECT_DECERR && resp == RESP_DECERR) return 1'b1;
      if (r.kind == EXPECT_SLVERR && resp == RESP_SLVERR) return 1'b1;
      if (r.either && (resp == RESP_DECERR || resp == RESP_SLVERR)) return 1'b1;
      return 1'b0;
    endfunction

    // Write responses at an initiator port
    virtual function void init_b(int unsigned node, id_t id, logic [1:0] resp);
      bn_ref_rec r;
      if (wr_open[node][id].size() == 0) begin
        error($sformatf("B at node %0d for ID %0d with no outstanding write", node, id));
        return;
      end
      r = wr_open[node][id].pop_front();
      r.completed = 1'b1;
      r.t_done = $time;
      r.txn.resp.push_back(resp);
      r.txn.t_end = $time;
      writes_done++;
      write_latency_sum += longint'(r.t_done - r.txn.t_start);
      if (r.kind != EXPECT_NETWORK) begin
        if (r.kind == EXPECT_DECERR) decerr_seen++;
        else overlong_seen++;
        if (!own_error_ok(r, resp))
          error($sformatf(
                "%s: BRESP %0d, expected %s",
                r.txn.describe(),
                resp,
                r.kind == EXPECT_DECERR ? "DECERR" : "SLVERR"
                ));
        return;
      end
      if (r.slice_match != null && !r.partial && resp == r.slice_match.resp[0]) begin
        if (resp != RESP_OKAY) slice_err_seen++;
        return;
      end
      // Judge an aborted write against the newest reset event, because the event that aborted it
      // began before this answer. A write that waited in its NI through an earlier event and was
      // aborted by a later one may land after writes issued between the two.
      if (r.exposed && resp == RESP_SLVERR) begin
        aborted_seen++;
        if (check_late_writes && r.slice_match != null && r.landed_after_gen >= reset_events)
          error($sformatf(
                "%s: aborted, but performed after a write issued once reset event %0d ended",
                r.txn.describe(),
                r.landed_after_gen
                ));
        return;
      end
      if (r.slice_match == null)
        error($sformatf(
              "%s: BRESP %0d but the write was never performed at the slice", r.txn.describe(), resp
              ));
      else
        error($sformatf(
              "%s: BRESP %0d, slice answered %0d%s",
              r.txn.describe(),
              resp,
              r.slice_match.resp[0],
              r.partial ? " on a partial write" : ""
              ));
    endfunction

    // Read beats at an initiator port
    virtual function void init_r(int unsigned node, id_t id, data_t data, logic [1:0] resp,
                                 logic last);
      bn_ref_rec r;
      if (rd_open[node][id].size() == 0) begin
        error($sformatf("R at node %0d for ID %0d with no outstanding read", node, id));
        return;
      end
      r = rd_open[node][id][0];
      r.r_data.push_back(data);
      r.r_resp.push_back(resp);
      if (last != (r.r_data.size() == r.txn.beats()))
        error($sformatf("%s: RLAST=%0d on beat %0d", r.txn.describe(), last, r.r_data.size()));
      if (last || r.r_data.size() == r.txn.beats()) begin
        void'(rd_open[node][id].pop_front());
        finish_read(r);
      end
    endfunction

    // Does slice read s explain the first count beats of r?
    function bit beats_match(bn_ref_rec r, bn_axi_txn s, int unsigned count);
      for (int b = 0; b < count; b++) begin
        if (s.resp[b] != r.r_resp[b]) return 1'b0;
        if (s.data[b] != r.r_data[b]) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Find and claim the slice read behind a response
    function bit claim(bn_ref_rec r, int unsigned count);
      foreach (rd_unclaimed[r.target][i]) begin
        bn_axi_txn s;
        s = rd_unclaimed[r.target][i];
        if (same_shape(s, r.txn) && s.t_end >= r.txn.t_start && beats_match(r, s, count)) begin
          r.slice_match = s;
          rd_unclaimed[r.target].delete(i);
          return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    function void finish_read(bn_ref_rec r);
      int unsigned beats;
      int unsigned known;
      bit ok;
      r.completed = 1'b1;
      r.t_done = $time;
      r.txn.t_end = $time;
      r.txn.resp = r.r_resp;
      r.txn.data = r.r_data;
      reads_done++;
      read_latency_sum += longint'(r.t_done - r.txn.t_start);
      beats = r.r_data.size();
      for (int b = 0; b < beats; b++) begin
        if (r.r_resp[b] inside {RESP_SLVERR, RESP_DECERR} && r.r_data[b] != '0) begin
          error($sformatf(
                "%s: beat %0d has error response %0d with nonzero RDATA",
                r.txn.describe(),
                b,
                r.r_resp[b]
                ));
          break;
        end
      end
      if (r.kind != EXPECT_NETWORK) begin
        if (r.kind == EXPECT_DECERR) decerr_seen++;
        else overlong_seen++;
        for (int b = 0; b < beats; b++) begin
          if (!own_error_ok(r, r.r_resp[b])) begin
            error($sformatf(
                  "%s: RRESP %0d on beat %0d, expected %s",
                  r.txn.describe(),
                  r.r_resp[b],
                  b,
                  r.kind == EXPECT_DECERR ? "DECERR" : "SLVERR"
                  ));
            break;
          end
        end
        return;
      end

      // Whole burst from one slice read
      if (!r.exposed) begin
        ok = beats == r.txn.beats() && claim(r, beats);
        if (ok) foreach (r.r_resp[b]) if (r.r_resp[b] != RESP_OKAY) slice_err_seen++;
      end

      // A read that a reset event may have aborted returns a prefix of its slice read and then
      // SLVERR beats with RDATA 0. A slice may answer SLVERR with RDATA 0 as well, so an SLVERR
      // beat never identifies a slice read, and only the beats up to the last other one are
      // matched. Matching more let an all-SLVERR abort claim another read's slice read.
      if (r.exposed) begin
        known = 0;
        for (int b = 0; b < beats; b++) if (r.r_resp[b] != RESP_SLVERR) known = b + 1;
        ok = known == 0 || claim(r, known);
        if (ok && known < beats) aborted_seen++;
        if (ok && known == beats)
          foreach (r.r_resp[b]) if (r.r_resp[b] != RESP_OKAY) slice_err_seen++;
      end
      if (!ok)
        error($sformatf(
              "%s: read data or response matches no slice read since the AR at %0t",
              r.txn.describe(),
              r.txn.t_start
              ));
    endfunction

    // Match a slice write to an issued write
    function bit write_fits(bn_ref_rec r, bn_axi_txn s, output bit partial);
      bit cut;
      partial = 1'b0;
      cut = 1'b0;
      if (!same_shape(r.txn, s)) return 1'b0;
      for (int b = 0; b < s.beats(); b++) begin
        strb_t mask;
        data_t lanes;
        if (s.strb[b] == '0 && r.txn.strb[b] != '0) begin
          cut = 1'b1;
          partial = 1'b1;
          continue;
        end
        if (cut && s.strb[b] != '0) return 1'b0;
        if (s.strb[b] != r.txn.strb[b]) return 1'b0;
        mask = s.strb[b];
        for (int i = 0; i < BUS_BYTES; i++) lanes[i*8+:8] = {8{mask[i]}};
        if ((s.data[b] & lanes) != (r.txn.data[b] & lanes)) return 1'b0;
      end
      return 1'b1;
    endfunction

    // Accesses performed at a slice
    virtual function void slice_access(bn_axi_txn s);
      string kind;
      kind = "a read";
      if (s.write) kind = "a write";
      if (model.target(s.addr) != s.node || !model.mapped(s.addr))
        error($sformatf("slice %0d got %s for address %08h", s.node, kind, s.addr));
      if (s.write) begin
        slice_writes++;
        slice_write(s);
      end else begin
        slice_reads++;
        for (int b = 0; b < s.beats(); b++) begin
          addr_t word;
          word = word_of(beat_addr(s.addr, s.size, s.len, s.burst, b));
          if (s.resp[b] == RESP_OKAY && s.data[b] != shadow_word(word)) begin
            error($sformatf("slice %0d read of %08h differs from the shadow memory", s.node, word));
            break;
          end
        end
        rd_unclaimed[s.node].push_back(s);
      end
    endfunction

    function void slice_write(bn_axi_txn s);
      int found;
      bit partial;
      bn_ref_rec r;
      found = -1;
      foreach (wr_candidates[s.node][i]) begin
        bit p;
        if (write_fits(wr_candidates[s.node][i], s, p)) begin
          found   = i;
          partial = p;
          if (!wr_candidates[s.node][i].completed) break;
        end
      end
      if (s.resp[0] == RESP_OKAY) begin
        for (int b = 0; b < s.beats(); b++) begin
          addr_t word;
          word = word_of(beat_addr(s.addr, s.size, s.len, s.burst, b));
          shadow[word] = merge_strb(shadow_word(word), s.data[b], s.strb[b]);
        end
      end
      if (found < 0) begin
        error($sformatf(
              "slice %0d performed a write at %08h len %0d that no initiator issued",
              s.node,
              s.addr,
              s.len
              ));
        return;
      end
      r = wr_candidates[s.node][found];
      wr_candidates[s.node].delete(found);
      r.slice_match = s;
      r.t_performed = $time;
      r.partial = partial;
      if (partial) partial_seen++;
      if (r.completed)
        error($sformatf(
              "%s: performed at the slice after its response at %0t", r.txn.describe(), r.t_done));
      if (partial && !r.exposed && !r.dropped)
        error($sformatf("%s: performed in part with no reset event", r.txn.describe()));

      // A dropped or aborted write lands before any write issued after the reset event that
      // ended it. One that was still waiting in its NI is injected after recovery, in any order.
      r.landed_after_gen = newest_gen_done[s.node];
      if (check_late_writes && r.pre_reset_gen != 0 && r.landed_after_gen >= r.pre_reset_gen)
        r.landed_late = 1'b1;
      if (check_late_writes && r.dropped && r.landed_after_gen >= r.drop_gen)
        error($sformatf(
              "%s: dropped at reset event %0d but performed after a write issued once it ended",
              r.txn.describe(),
              r.drop_gen
              ));
      if (!r.exposed && r.issue_gen > newest_gen_done[s.node])
        newest_gen_done[s.node] = r.issue_gen;

      // Same-ID writes of one initiator to one target land in AW order
      foreach (wr_candidates[s.node][i]) begin
        bn_ref_rec e;
        e = wr_candidates[s.node][i];
        if (e.txn.node == r.txn.node && e.txn.id == r.txn.id && e.txn.t_start < r.txn.t_start &&
            !e.exposed && !e.dropped && !r.exposed) begin
          error($sformatf(
                "%s: performed before an older write of the same ID (%s)",
                r.txn.describe(),
                e.txn.describe()
                ));
          break;
        end

        // An older write that a reset event found unperformed is judged once its answer is known
        if (e.txn.node == r.txn.node && e.txn.id == r.txn.id && e.txn.t_start < r.txn.t_start &&
            e.exposed && !e.dropped && !r.dropped && e.overtaken_by == null)
          e.overtaken_by = r;
      end
    endfunction

    // A tier's reset pin fell. Every transaction in flight may now be aborted.
    function void reset_begin(int unsigned first_node, int unsigned count);
      resets_active++;
      reset_events++;
      event_time[reset_events] = $time;
      tier_event[first_node/TILES_PER_TIER] = reset_events;
      own_recovery = '{default: 1'b0};
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          foreach (wr_open[n][i][k]) wr_open[n][i][k].exposed = 1'b1;
          foreach (rd_open[n][i][k]) rd_open[n][i][k].exposed = 1'b1;
        end
        foreach (wr_candidates[n][k]) begin
          wr_candidates[n][k].exposed = 1'b1;
          if (wr_candidates[n][k].pre_reset_gen == 0) begin
            wr_candidates[n][k].pre_reset_gen = reset_events;
            exposed_writes.push_back(wr_candidates[n][k]);
          end
        end
      end
    endfunction

    // The initiators of a tier took its reset, which reaches them through their own synchronizer
    // a few edges after the pin. They lose their transactions, including those accepted since the
    // pin fell.
    function void devices_reset(int unsigned first_node, int unsigned count);
      int unsigned gen;
      gen = tier_event[first_node/TILES_PER_TIER];
      for (int n = int'(first_node); n < int'(first_node + count); n++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          foreach (wr_open[n][i][k]) begin
            wr_open[n][i][k].dropped  = 1'b1;
            wr_open[n][i][k].drop_gen = gen;
            dropped_seen++;
          end
          foreach (rd_open[n][i][k]) begin
            rd_open[n][i][k].dropped = 1'b1;
            dropped_seen++;
          end
          wr_open[n][i].delete();
          rd_open[n][i].delete();
        end
      end
    endfunction

    // A tier's reset pins are both high again. Its own requests from now on cannot have been
    // injected before it entered recovery, so they are not exposed.
    function void tier_released(int unsigned first_node);
      own_recovery[first_node/TILES_PER_TIER] = 1'b1;
    endfunction

    function void reset_end();
      if (resets_active != 0) resets_active--;
      if (resets_active == 0)
        foreach (event_time[g]) if (!event_release.exists(g)) event_release[g] = $time;
    endfunction

    // Some tier reported on the bond that it has left recovery
    function void recovery_exit(time t);
      if (exit_times.size() == 0 || exit_times[$] < event_time[reset_events])
        $display("%0t cycle %0d: first exit from recovery reported on the bond", t, cycle_of(t));
      exit_times.push_back(t);
    endfunction

    function time exit_after(time t);
      foreach (exit_times[i]) if (exit_times[i] > t) return exit_times[i];
      return 0;
    endfunction

    function time exit_before(time t);
      time found;
      found = 0;
      foreach (exit_times[i]) if (exit_times[i] <= t) found = exit_times[i];
      return found;
    endfunction

    function void late_note(string msg);
      late_allowed++;
      if (late_allowed <= max_error_prints) $display("%0t scoreboard: %s", $time, msg);
    endfunction

    function void late_fault(string msg);
      late_faults++;
      error(msg);
    endfunction

    // Judge every write that a reset event found unperformed, by how it was answered and when it
    // was performed. Every tier is in recovery from the time the reset tier leaves reset until the
    // first exit that the bond reports. The reset tier leaves reset no earlier than three cycles
    // after its pins rise, and after a short pulse the sequencer's hold keeps it in reset for about
    // 20 cycles from the fall, so the window starts at the later of 3 cycles after the rise and 24
    // after the fall. A write can wait in its NI through one event and be injected, dropped or
    // aborted at a later one, so a dropped write is judged by the event that dropped it and an
    // aborted one by the last exit before its answer.
    function void judge_reset_writes();
      foreach (exposed_writes[i]) begin
        bn_ref_rec r;
        time t_event;
        time t_release;
        time t_exit;
        time t_answer_exit;
        int unsigned gen;
        bit performed;
        bit passed;
        bit aborted;
        bit after_exit;
        bit in_recovery;
        string what;
        r = exposed_writes[i];
        gen = r.dropped ? r.drop_gen : r.pre_reset_gen;
        t_event = event_time[gen];
        t_release = event_release.exists(gen) ? event_release[gen] : 0;
        t_exit = exit_after(t_release != 0 ? t_release : t_event);
        performed = r.slice_match != null;
        passed = r.completed && performed && !r.partial && r.txn.resp[0] == r.slice_match.resp[0];
        aborted = r.completed && !passed && r.txn.resp[0] == RESP_SLVERR;
        if (aborted) begin
          t_answer_exit = exit_before(r.t_done);
          if (t_answer_exit > t_event) t_exit = t_answer_exit;
        end
        after_exit = performed && t_exit != 0 && r.t_performed > t_exit;
        in_recovery = performed && t_release != 0 && r.t_performed > t_release + 3 * period &&
            r.t_performed > t_event + 24 * period &&
            (t_exit == 0 || r.t_performed <= t_exit);
        what = $sformatf(
            "%s (reset event %0d at cycle %0d, pins released at cycle %0d, %s exit from recovery at cycle %0d, performed at cycle %0d, answered at cycle %0d)",
            r.txn.describe(), gen, cycle_of(t_event), cycle_of(t_release),
            aborted ? "last" : "first",
            cycle_of(t_exit), performed ? cycle_of(r.t_performed) : 0,
            r.completed ? cycle_of(r.t_done) : 0);
        if (r.dropped) begin
          if (after_exit)
            late_fault({what, ": dropped by its own tier's reset but performed after recovery ",
                        "ended, when the network must have been quiet (Recovery, step 4)"});
        end else if (aborted) begin
          if (after_exit)
            late_fault({what, ": answered SLVERR as aborted but performed after recovery ended, ",
                        "when the network must have been quiet (Recovery, step 4)"});
        end else if (passed && r.txn.resp[0] != RESP_OKAY) begin
          if (after_exit || r.landed_late)
            late_note({what, ": performed after recovery with the slice's own error, allowed ",
                       "as a write held in its NI through recovery whose slice error is passed ",
                       "through (Recovery, steps 2 and 5; Errors, slice SLVERR or DECERR)"});
        end else if (passed) begin
          if (in_recovery)
            late_fault({what, ": answered OKAY but performed while every tier was in recovery. ",
                        "A write injected before recovery is aborted (Recovery, step 3), and a ",
                        "held one is injected only after recovery (Recovery, step 2)"});
          else if (after_exit && r.landed_late)
            late_note({what, ": performed after a write issued once the reset ended, allowed as ",
                       "a write held in its NI through recovery, whose order against other ",
                       "writes is free (Recovery, steps 2 and 5; Ordering)"});
        end
        if (r.overtaken_by != null && passed && r.overtaken_by.completed &&
            r.overtaken_by.slice_match != null && !r.overtaken_by.partial &&
            r.overtaken_by.txn.resp[0] == r.overtaken_by.slice_match.resp[0])
          late_fault({what, $sformatf(
                      ": performed after a newer write of the same ID (%s), and both were answered by the slice (Ordering, writes of one ID from one initiator to one target)",
                      r.overtaken_by.txn.describe())});
      end
    endfunction

    function int unsigned open_count();
      int unsigned c;
      c = 0;
      for (int n = 0; n < NUM_NODES; n++)
      for (int i = 0; i < NUM_IDS; i++) c += wr_open[n][i].size() + rd_open[n][i].size();
      return c;
    endfunction

    // List what is still waiting for an answer
    function void dump_open(int unsigned limit);
      int unsigned shown;
      shown = 0;
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          foreach (wr_open[n][i][k]) begin
            if (shown < limit)
              $display(
                  "open: %s since %0t, %s",
                  wr_open[n][i][k].txn.describe(),
                  wr_open[n][i][k].txn.t_start,
                  wr_open[n][i][k].slice_match != null ? "performed" : "not performed"
              );
            shown++;
          end
          foreach (rd_open[n][i][k]) begin
            if (shown < limit)
              $display(
                  "open: %s since %0t, %0d beats received",
                  rd_open[n][i][k].txn.describe(),
                  rd_open[n][i][k].txn.t_start,
                  rd_open[n][i][k].r_data.size()
              );
            shown++;
          end
        end
      end
    endfunction

    // End of test: everything answered, every slice read explained
    function void final_check();
      int unsigned unclaimed;
      if (check_late_writes) begin
        judge_reset_writes();
        $display(
            "scoreboard: %0d writes unperformed at a reset event, %0d exits from recovery seen; %0d late writes allowed by a rule, %0d faults",
            exposed_writes.size(), exit_times.size(), late_allowed, late_faults);
      end
      for (int n = 0; n < NUM_NODES; n++) begin
        for (int i = 0; i < NUM_IDS; i++) begin
          if (wr_open[n][i].size() != 0)
            error($sformatf(
                  "%s: no response by the end of the test", wr_open[n][i][0].txn.describe()));
          if (rd_open[n][i].size() != 0)
            error($sformatf(
                  "%s: no response by the end of the test", rd_open[n][i][0].txn.describe()));
        end
      end
      unclaimed = 0;
      for (int n = 0; n < NUM_NODES; n++) unclaimed += rd_unclaimed[n].size();
      if (unclaimed != 0 && reset_events == 0)
        error($sformatf("%0d slice reads were never returned to an initiator", unclaimed));
      else if (unclaimed != 0)
        $display("scoreboard: %0d slice reads belong to aborted or dropped reads", unclaimed);
    endfunction

    function void summary();
      $display(
          "scoreboard: %0d reads, %0d writes completed; %0d DECERR, %0d over-long, %0d slice errors",
          reads_done, writes_done, decerr_seen, overlong_seen, slice_err_seen);
      $display(
          "scoreboard: %0d slice writes, %0d slice reads; %0d aborted, %0d dropped, %0d partial writes",
          slice_writes, slice_reads, aborted_seen, dropped_seen, partial_seen);
      if (reads_done != 0 || writes_done != 0)
        $display(
            "scoreboard: mean latency %0d ps per read, %0d ps per write",
            reads_done != 0 ? read_latency_sum / 64'(reads_done) : 0,
            writes_done != 0 ? write_latency_sum / 64'(writes_done) : 0
        );
    endfunction
  endclass

endpackage
/* verilator lint_on BLKSEQ */
