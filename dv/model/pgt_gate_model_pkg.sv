// Gate schedule reference model

package pgt_gate_model_pkg;

  localparam longint NEVER = 64'sh3FFF_FFFF_FFFF_FFFF;
  localparam longint NS_PER_SECOND = 64'd1_000_000_000;
  `include "pgt_defs.vh"

  // Saturation of the times to a close and to the next hold rise
  localparam longint UNTIL_LIMIT = (64'd1 << PGT_UNTIL_WIDTH) - 1;
  localparam real CORE_NS = 5.0 / 3.0;
  localparam int OP_SET = 0;
  localparam int OP_HOLD = 1;
  localparam int OP_RELEASE = 2;

  // Register offsets within a port's gate block
  localparam int GATE_BLOCK = 'h0C00;
  localparam int GATE_STRIDE = 'h40;

  // Commit lead and the longest cycle the commit uses
  localparam longint COMMIT_LEAD = 8000;
  localparam longint COMMIT_CYCLES = 4000;
  localparam longint CYCLE_LIMIT = 64'h7FFF_FFFF;

  // Cycle start at or before a time, for times on either side of the base
  function automatic longint cycle_floor(longint base, longint cycle, longint at);
    longint count = (at - base) / cycle;
    if (base + count * cycle > at) count--;
    return base + count * cycle;
  endfunction

  typedef struct {
    longint start;
    longint stop;
  } span_t;

  class pgt_gate_list;
    bit [7:0] gates[64];
    bit [1:0] op[64];
    longint interval[64];
    int length = 1;
    longint base;
    longint cycle;
    longint hold_advance;
    longint wake_lead;
    longint min_sleep;

    function pgt_gate_list copy();
      pgt_gate_list other = new;
      other.gates = gates;
      other.op = op;
      other.interval = interval;
      other.length = length;
      other.base = base;
      other.cycle = cycle;
      other.hold_advance = hold_advance;
      other.wake_lead = wake_lead;
      other.min_sleep = min_sleep;
      return other;
    endfunction

    // Offset of entry k in its cycle, or -1 when the entry is skipped
    function longint offset(int k);
      longint sum = 0;
      for (int i = 0; i < k; i++) sum += interval[i];
      return sum < cycle ? sum : -1;
    endfunction

    // End of entry k in its cycle; the last entry reached runs to the cycle end
    function longint finish(int k);
      longint next;
      if (k + 1 >= length) return cycle;
      next = offset(k + 1);
      return next < 0 ? cycle : next;
    endfunction

    function longint silent_length();
      longint total = 0;
      for (int k = 0; k < length; k++)
        if (offset(k) >= 0 && gates[k] == 0) total += finish(k) - offset(k);
      return total;
    endfunction
  endclass

  // One entry in force over an absolute time span
  class pgt_gate_slot;
    longint start;
    longint stop;
    bit [7:0] gates;
    bit [1:0] op;
    int entry;
    int phase;
    longint hold_advance;
    longint wake_lead;
    longint min_sleep;
    longint close_at[8];
    longint open_at[8];
    longint reopen_close[8];
    longint open_since[8];
    longint run_start;
    longint run_stop;
  endclass

  // A list in force from a start time; a null list leaves every gate open
  class pgt_gate_phase;
    pgt_gate_list list;
    longint start;
    longint armed_at;
    int serial;
  endclass

  class pgt_gate_port;
    int port;
    real lead_ns;
    real port_ns;
    bit enabled = 0;
    bit pending = 0;
    pgt_gate_list admin;
    pgt_gate_phase phases[$];
    pgt_gate_slot slots[$];
    span_t holds[$];
    span_t programmed[$];
    span_t lpis[$];
    span_t lpi_schedule[$];
    span_t on_wire[$];
    longint window_start = 0;
    longint window_stop = -1;
    longint horizon = 0;
    int cursor = 0;
    int serial = 0;
    int swaps = 0;

    function new(int index);
      port = index;
      port_ns = index < 2 ? 6.4 : 8.0;
      lead_ns = 232.0 * CORE_NS + 3.0 * port_ns;
      admin = new;
      admin.cycle = 1000;
      phases.push_back(none_phase(-NEVER));
    endfunction

    function pgt_gate_phase none_phase(longint start);
      pgt_gate_phase phase = new;
      phase.list = null;
      phase.start = start;
      phase.armed_at = start;
      phase.serial = serial++;
      return phase;
    endfunction

    function bit armed(longint now);
      return phases[phases.size()-1].start > now && phases[phases.size()-1].list != null;
    endfunction

    function longint armed_base();
      return phases[phases.size()-1].start;
    endfunction

    function bit operating(longint now);
      foreach (phases[i]) if (phases[i].start <= now && phases[i].list != null) return 1;
      return 0;
    endfunction

    // Scheduler enable
    function void enable(bit value, longint now);
      if (value == enabled) return;
      enabled = value;
      phases.delete();
      phases.push_back(none_phase(-NEVER));
      window_stop = -1;
    endfunction

    // Lead a base time needs at a commit write or a step: more while LPI is requested
    function longint lead_at(longint now);
      pgt_gate_list operating = null;
      foreach (phases[i]) if (phases[i].start <= now) operating = phases[i].list;
      if (operating != null && lpi(now)) return COMMIT_LEAD + operating.wake_lead;
      return COMMIT_LEAD;
    endfunction

    // Commit the admin list; returns the effective base time. A base time earlier than the
    // write plus the commit lead moves forward by whole cycles.
    function longint commit(longint now);
      pgt_gate_phase phase;
      pgt_gate_list list;
      longint earliest;
      if (!enabled || armed(now)) return -1;
      list = admin.copy();
      if (list.cycle > CYCLE_LIMIT) list.cycle = CYCLE_LIMIT;
      earliest = now + lead_at(now);
      if (list.base < earliest)
        list.base += ((earliest - list.base + list.cycle - 1) / list.cycle) * list.cycle;
      phase = new;
      phase.list = list;
      phase.start = list.base;
      phase.armed_at = now;
      phase.serial = serial++;
      phases.push_back(phase);
      window_stop = -1;
      return list.base;
    endfunction

    // Clearing CTRL bit 0, with the timeline before it kept for later queries: from now on every
    // gate is open and hold is low
    function void stop(longint now);
      phases.push_back(none_phase(now));
      window_stop = -1;
    endfunction

    // Move an armed swap to the base time that the block chose
    function void rebase(longint base);
      pgt_gate_phase phase = phases[phases.size()-1];
      if (phase.list == null) return;
      phase.list.base = base;
      phase.start = base;
      window_stop = -1;
    endfunction

    // Time at which an armed swap was seen armed
    function void armed_seen(longint at);
      phases[phases.size()-1].armed_at = at;
      window_stop = -1;
    endfunction

    // After a step, an armed swap whose base time lies within the lead of the new time
    // happens at the realignment, keeping its base time for the position
    function void step(longint prior, longint now, longint realigned);
      pgt_gate_phase phase = phases[phases.size()-1];
      longint lead = lead_at(prior);
      window_stop = -1;
      if (phase.list == null || phase.start <= prior || phase.start >= now + lead) return;
      phase.start = realigned;
    endfunction

    // Drop phases that ended long ago
    function void prune(longint now);
      while (phases.size() > 2 && phases[2].start < now - 4 * longest_cycle() - 1_000_000)
        void'(phases.pop_front());
    endfunction

    function longint longest_cycle();
      longint longest = 1000;
      foreach (phases[i]) if (phases[i].list != null && phases[i].list.cycle > longest)
        longest = phases[i].list.cycle;
      return longest;
    endfunction

    function longint longest_lead();
      longint longest = 0;
      foreach (phases[i]) begin
        if (phases[i].list == null) continue;
        if (phases[i].list.hold_advance > longest) longest = phases[i].list.hold_advance;
        if (phases[i].list.wake_lead > longest) longest = phases[i].list.wake_lead;
      end
      return longest;
    endfunction

    // Make sure the timeline covers now with margin on both sides
    function void ensure(longint now);
      if (now >= window_start + horizon && now <= window_stop - horizon && window_stop > 0) return;
      build(now);
    endfunction

    function void build(longint now);
      longint span = 3 * longest_cycle() + longest_lead() + 2000;
      prune(now);
      build_range(now - span, now + 2 * span);
    endfunction

    // Timeline over a range with a margin of two spans on either side
    function void build_range(longint from, longint to);
      longint span = 3 * longest_cycle() + longest_lead() + 2000;
      horizon = span;
      window_start = from - span;
      window_stop = to + 2 * span;
      slots.delete();
      for (int i = 0; i < phases.size(); i++) begin
        longint stop = i + 1 < phases.size() ? phases[i+1].start : NEVER;
        add_phase(phases[i], i, stop);
      end
      annotate();
      cursor = 0;
    endfunction

    function void push_slot(longint start, longint stop, bit [7:0] gates, bit [1:0] op,
                            int entry, int phase, pgt_gate_list list);
      pgt_gate_slot slot = new;
      slot.start = start;
      slot.stop = stop;
      slot.gates = gates;
      slot.op = op;
      slot.entry = entry;
      slot.phase = phase;
      slot.hold_advance = list == null ? 0 : list.hold_advance;
      slot.wake_lead = list == null ? 0 : list.wake_lead;
      slot.min_sleep = list == null ? 0 : list.min_sleep;
      slots.push_back(slot);
    endfunction

    function void add_phase(pgt_gate_phase phase, int index, longint phase_stop);
      longint low = phase.start > window_start ? phase.start : window_start;
      longint high = phase_stop < window_stop ? phase_stop : window_stop;
      pgt_gate_list list = phase.list;
      longint cycle_start;
      longint offsets[64];
      longint ends[64];
      if (low >= high) return;
      if (list == null) begin
        push_slot(low, high, 8'hFF, 2'(OP_SET), 0, index, null);
        return;
      end
      for (int k = 0; k < list.length; k++) begin
        offsets[k] = list.offset(k);
        ends[k] = list.finish(k);
      end
      cycle_start = cycle_floor(list.base, list.cycle, low);
      while (cycle_start < high) begin
        for (int k = 0; k < list.length; k++) begin
          longint start = cycle_start + offsets[k];
          longint stop = cycle_start + ends[k];
          if (offsets[k] < 0) break;
          if (stop <= low) continue;
          if (start >= high) break;
          push_slot(start > low ? start : low, stop < high ? stop : high, list.gates[k],
                    list.op[k], k, index, list);
        end
        cycle_start += list.cycle;
      end
    endfunction

    // Look-ahead annotations, hold spans and LPI spans of the timeline
    function void annotate();
      int count = slots.size();
      span_t spans[$];
      longint open_rise = NEVER;
      bit carried = 0;
      for (int i = count - 1; i >= 0; i--) begin
        pgt_gate_slot slot = slots[i];
        pgt_gate_slot next = i + 1 < count ? slots[i+1] : null;
        for (int c = 0; c < 8; c++) begin
          if (slot.gates[c]) begin
            slot.close_at[c] = next == null ? NEVER : next.gates[c] ? next.close_at[c] : slot.stop;
            slot.open_at[c] = slot.start;
            slot.reopen_close[c] = slot.close_at[c];
          end else begin
            slot.close_at[c] = slot.start;
            slot.open_at[c] = next == null ? NEVER : next.gates[c] ? next.start : next.open_at[c];
            slot.reopen_close[c] = next == null ? NEVER :
                next.gates[c] ? next.close_at[c] : next.reopen_close[c];
          end
        end
        if (slot.gates == 0)
          slot.run_stop = next == null ? NEVER : next.gates == 0 ? next.run_stop : slot.stop;
        else slot.run_stop = slot.start;
      end
      for (int i = 0; i < count; i++) begin
        pgt_gate_slot slot = slots[i];
        for (int c = 0; c < 8; c++)
          slot.open_since[c] = !slot.gates[c] ? NEVER : i > 0 && slots[i-1].gates[c] ?
              slots[i-1].open_since[c] : slot.start;
        if (slot.gates != 0) slot.run_start = slot.stop;
        else if (i > 0 && slots[i-1].gates == 0) slot.run_start = slots[i-1].run_start;
        else slot.run_start = slot.start;
      end

      // Programmed hold, with the carry rule across a swap
      programmed.delete();
      for (int i = 0; i < count; i++) begin
        pgt_gate_slot slot = slots[i];
        bit crossing = i > 0 && slots[i-1].phase != slot.phase;
        if (crossing && open_rise == NEVER && phases[slots[i-1].phase].list != null)
          open_rise = rise_before(phases[slots[i-1].phase].list, slot.start);
        if (crossing && open_rise != NEVER && phases[slot.phase].list == null) begin
          programmed.push_back('{open_rise, slot.start});
          open_rise = NEVER;
        end
        if (crossing && open_rise != NEVER) carried = 1;
        if (carried && open_rise != NEVER && slots[i-1].gates == 0 && slot.gates != 0) begin
          programmed.push_back('{open_rise, slot.start});
          open_rise = NEVER;
          carried = 0;
        end
        if (slot.op == OP_RELEASE && open_rise != NEVER) begin
          programmed.push_back('{open_rise, slot.start});
          open_rise = NEVER;
          carried = 0;
        end
        // A set-and-hold entry 0 of a swap rises ahead of the base time once armed, the first
        // list of a port included
        if (slot.op == OP_HOLD && open_rise == NEVER) begin
          longint rise = slot.start - slot.hold_advance;
          longint phase_start = phases[slot.phase].start;
          if (crossing && slot.start == phase_start && phases[slot.phase].armed_at < phase_start)
            phase_start = phases[slot.phase].armed_at;
          open_rise = rise > phase_start ? rise : phase_start;
        end
        if (slot.op == OP_HOLD) carried = 0;
      end
      if (open_rise != NEVER) programmed.push_back('{open_rise, NEVER});

      // Silent runs give silent hold, and the long ones LPI
      lpis.delete();
      spans = programmed;
      for (int i = 0; i < count; i++) begin
        pgt_gate_slot slot = slots[i];
        pgt_gate_slot last;
        int boundary;
        int j;
        bit long_run;
        longint wake;
        if (slot.gates != 0 || slot.run_start != slot.start) continue;
        spans.push_back('{slot.run_start, slot.run_stop});

        // Find where the run ends and the first swap within it
        last = slot;
        boundary = -1;
        for (j = i + 1; j < count && slots[j].gates == 0; j++) begin
          last = slots[j];
          if (boundary < 0 && slots[j].phase != slot.phase) boundary = j;
        end
        if (boundary < 0 && j < count && slots[j].phase != slot.phase) boundary = j;

        // Judge a run cut by the end of the timeline by the list in force there, because a
        // run that starts in an open list can continue into an all-silent list armed next
        if (slot.run_stop == NEVER) begin
          if (phases[last.phase].list == null ||
              phases[last.phase].list.silent_length() != phases[last.phase].list.cycle)
            continue;
          long_run = 1;
          wake = NEVER;
        end
        else begin
          long_run = slot.run_stop - slot.run_start > last.wake_lead + last.min_sleep;
          wake = slot.run_stop - last.wake_lead;
        end

        // Judge the run again at a swap armed within it
        if (boundary >= 0 && phases[slots[boundary].phase].armed_at > slot.run_start) begin
          longint armed = phases[slots[boundary].phase].armed_at;
          bit was_long = long_alone(phases[slot.phase].list, slot.run_start);
          if (long_run) lpis.push_back('{was_long ? slot.run_start : armed, wake});
          else if (was_long) lpis.push_back('{slot.run_start, armed});
        end
        else if (long_run) lpis.push_back('{slot.run_start, wake});
      end
      merge_into(spans, holds);

      // At the client a frame in flight at the start of a run holds lpi_req low until its last
      // beat, and a paused fragment can hold it through the whole run
      lpi_schedule = lpis;
      lpis.delete();
      begin
        int first = 0;
        foreach (lpi_schedule[k]) begin
          longint start = lpi_schedule[k].start;
          while (first < on_wire.size() && on_wire[first].stop <= start) first++;
          for (int j = first; j < on_wire.size() && j < first + 4; j++)
            if (on_wire[j].start < lpi_schedule[k].start && on_wire[j].stop > start)
              start = on_wire[j].stop;
          if (start < lpi_schedule[k].stop) lpis.push_back('{start, lpi_schedule[k].stop});
        end
      end
    endfunction

    // Whether a list alone would give LPI to its silent run from a time
    function bit long_alone(pgt_gate_list list, longint from);
      longint cycle_start;
      if (list == null) return 0;
      if (list.silent_length() == list.cycle) return 1;
      cycle_start = cycle_floor(list.base, list.cycle, from);
      for (int turn = 0; turn < 3; turn++) begin
        for (int k = 0; k < list.length; k++) begin
          longint start = cycle_start + list.offset(k);
          if (list.offset(k) < 0) break;
          if (start > from && list.gates[k] != 0)
            return start - from > list.wake_lead + list.min_sleep;
        end
        cycle_start += list.cycle;
      end
      return 1;
    endfunction

    // A hold entry of the old list just after a swap whose advance starts before the swap
    // still raises hold, because only rises after the base time come from the new list.
    function longint rise_before(pgt_gate_list list, longint at);
      longint cycle_start = cycle_floor(list.base, list.cycle, at);
      longint best = NEVER;
      for (int turn = 0; turn < 2; turn++) begin
        for (int k = 0; k < list.length; k++) begin
          longint start = cycle_start + list.offset(k);
          if (list.offset(k) < 0) break;
          if (list.op[k] == OP_HOLD && start >= at && start - list.hold_advance < at &&
              start - list.hold_advance < best)
            best = start - list.hold_advance;
        end
        cycle_start += list.cycle;
      end
      return best;
    endfunction

    // Union of spans, sorted by start
    function automatic void merge_into(span_t spans[$], ref span_t result[$]);
      result.delete();
      spans.sort() with (item.start);
      foreach (spans[i]) begin
        if (result.size() != 0 && spans[i].start <= result[result.size()-1].stop) begin
          if (spans[i].stop > result[result.size()-1].stop)
            result[result.size()-1].stop = spans[i].stop;
        end else result.push_back(spans[i]);
      end
    endfunction

    // Queries
    function pgt_gate_slot slot_at(longint now);
      ensure(now);
      if (cursor >= slots.size()) cursor = 0;
      while (cursor > 0 && slots[cursor].start > now) cursor--;
      while (cursor + 1 < slots.size() && slots[cursor].stop <= now) cursor++;
      return slots[cursor];
    endfunction

    function pgt_gate_slot slot_near(longint now);
      pgt_gate_slot slot = slot_at(now);
      int index = cursor;
      while (index > 0 && slots[index].start > now) index--;
      while (index + 1 < slots.size() && slots[index].stop <= now) index++;
      return slots[index];
    endfunction

    function bit gate(int klass, longint now);
      if (!enabled) return 1;
      return slot_near(now).gates[klass];
    endfunction

    // Open now or opening within the start latency
    function bit may_start(int klass, longint now);
      pgt_gate_slot slot;
      if (!enabled) return 1;
      slot = slot_near(now);
      return slot.gates[klass] || early(klass, now);
    endfunction

    // A port shows one opening time, so a later opening within the lead waits until the
    // nearer one has passed
    function bit early(int klass, longint now);
      pgt_gate_slot slot;
      if (!enabled) return 0;
      slot = slot_near(now);
      if (slot.gates[klass] || real'(slot.open_at[klass] - now) > lead_ns) return 0;
      for (int c = 0; c < 8; c++)
        if (!slot.gates[c] && slot.open_at[c] != NEVER && slot.open_at[c] < slot.open_at[klass])
          return 0;
      return 1;
    endfunction

    function longint opening(int klass, longint now);
      return slot_near(now).open_at[klass];
    endfunction

    // Gap to the latest opening of the port less than L_max before an opening, NEVER when there
    // is none. The later opening is shown only once the nearer one has passed, so a frame for it
    // can start up to L_max less that gap late.
    function longint opening_gap(longint at);
      int i;
      ensure(at);
      i = slots.size() - 1;
      while (i > 0 && slots[i].start > at) i--;
      for (int j = i; j > 0 && real'(at - slots[j].start) < lead_ns; j--)
        if (slots[j].start < at && slots[j-1].stop == slots[j].start &&
            (slots[j].gates & ~slots[j-1].gates) != 0)
          return at - slots[j].start;
      return NEVER;
    endfunction

    function longint until_close(int klass, longint now);
      pgt_gate_slot slot;
      longint close;
      if (!enabled) return UNTIL_LIMIT;
      slot = slot_near(now);
      close = slot.gates[klass] ? slot.close_at[klass] : slot.reopen_close[klass];
      return saturate(close, now);
    endfunction

    function longint saturate(longint at, longint now);
      if (at == NEVER || at - now >= UNTIL_LIMIT) return UNTIL_LIMIT;
      return at - now > 0 ? at - now : 0;
    endfunction

    function int span_index(const ref span_t spans[$], longint now);
      foreach (spans[i]) if (spans[i].stop > now) return i;
      return -1;
    endfunction

    function bit in_spans(const ref span_t spans[$], longint now);
      int i = span_index(spans, now);
      return i >= 0 && spans[i].start <= now;
    endfunction

    function bit hold(longint now);
      if (!enabled) return 0;
      ensure(now);
      return in_spans(holds, now);
    endfunction

    function bit lpi(longint now);
      if (!enabled) return 0;
      ensure(now);
      return in_spans(lpi_schedule, now);
    endfunction

    function longint until_hold(longint now);
      int i;
      if (!enabled) return UNTIL_LIMIT;
      ensure(now);
      i = span_index(holds, now);
      if (i < 0) return UNTIL_LIMIT;
      return saturate(holds[i].start, now);
    endfunction

    // A close that starts a long silent run, or a next hold kept into one
    function bit long_run_at(longint at);
      pgt_gate_slot slot;
      if (at == NEVER) return 0;
      slot = slot_near(at);
      if (slot.gates != 0 || slot.run_start != at) return 0;
      return slot.run_stop == NEVER || slot.run_stop - slot.run_start >
          slot.wake_lead + slot.min_sleep;
    endfunction

    function bit close_lpi(int klass, longint now);
      pgt_gate_slot slot;
      longint close;
      int i;
      if (!enabled) return 0;
      slot = slot_near(now);
      close = slot.gates[klass] ? slot.close_at[klass] : slot.reopen_close[klass];
      if (long_run_at(close)) return 1;
      i = span_index(holds, now);
      if (i < 0) return 0;
      foreach (lpi_schedule[j])
        if (lpi_schedule[j].start >= holds[i].start && lpi_schedule[j].start < holds[i].stop &&
            lpi_schedule[j].start >= now)
          return 1;
      return 0;
    endfunction

    // Classes that may start at a time, all at once, for the interface checker
    function bit [7:0] starts(longint now);
      pgt_gate_slot slot;
      bit [7:0] result = 0;
      longint nearest = NEVER;
      if (!enabled) return 8'hFF;
      slot = slot_near(now);
      for (int c = 0; c < 8; c++)
        if (!slot.gates[c] && slot.open_at[c] < nearest) nearest = slot.open_at[c];
      for (int c = 0; c < 8; c++)
        result[c] = slot.gates[c] || (slot.open_at[c] != NEVER && slot.open_at[c] == nearest &&
                                      real'(slot.open_at[c] - now) <= lead_ns);
      return result;
    endfunction

    // Unsaturated distance to each class's close, NEVER when it never closes
    function void close_distances(longint now, output longint distance[8]);
      pgt_gate_slot slot;
      if (!enabled) begin
        foreach (distance[c]) distance[c] = NEVER;
        return;
      end
      slot = slot_near(now);
      for (int c = 0; c < 8; c++) begin
        longint close = slot.gates[c] ? slot.close_at[c] : slot.reopen_close[c];
        distance[c] = close == NEVER ? NEVER : close > now ? close - now : 0;
      end
    endfunction

    // Unsaturated distance to the next hold rise, 0 while hold is high
    function longint hold_distance(longint now);
      int i;
      if (!enabled) return NEVER;
      ensure(now);
      i = span_index(holds, now);
      if (i < 0 || holds[i].start == NEVER) return NEVER;
      return holds[i].start > now ? holds[i].start - now : 0;
    endfunction

    // Next edge of any output after now, for the wake comparator
    function longint next_edge(longint now);
      longint best = NEVER;
      pgt_gate_slot slot;
      if (!enabled) return NEVER;
      slot = slot_at(now);
      if (cursor + 1 < slots.size()) best = slots[cursor+1].start;
      foreach (holds[i]) begin
        if (holds[i].start > now && holds[i].start < best) best = holds[i].start;
        if (holds[i].stop > now && holds[i].stop < best) best = holds[i].stop;
      end
      foreach (lpi_schedule[i]) begin
        if (lpi_schedule[i].start > now && lpi_schedule[i].start < best) best = lpi_schedule[i].start;
        if (lpi_schedule[i].stop > now && lpi_schedule[i].stop < best) best = lpi_schedule[i].stop;
      end
      return best;
    endfunction

    function longint open_since(int klass, longint now);
      if (!enabled) return -NEVER;
      return slot_near(now).open_since[klass];
    endfunction

    function longint close_time(int klass, longint now);
      if (!enabled) return NEVER;
      return slot_near(now).close_at[klass];
    endfunction

    function int entry(longint now);
      return slot_near(now).entry;
    endfunction

    // Register writes of this port's block
    function void reg_write(int offset, bit [31:0] value, longint now);
      case (offset)
        'h00: begin
          enable(value[0], now);
          if (value[1]) void'(commit(now));
        end
        'h04: admin.base = (admin.base / NS_PER_SECOND) * NS_PER_SECOND + value;
        'h08: admin.base = (longint'(value) * NS_PER_SECOND) + admin.base % NS_PER_SECOND;
        'h10: admin.cycle = value;
        'h14: admin.length = value[6:0];
        'h18: admin.hold_advance = value;
        'h1C: admin.wake_lead = value;
        'h20: write_index = value[5:0];
        'h24: write_entry = value[9:0];
        'h28: if (!armed(now)) begin
          admin.gates[write_index] = write_entry[7:0];
          admin.op[write_index] = write_entry[9:8];
          admin.interval[write_index] = value;
          write_index = (write_index + 1) % 64;
        end else write_index = (write_index + 1) % 64;
        default: ;
      endcase
    endfunction

    int write_index = 0;
    bit [9:0] write_entry = 0;
  endclass

  pgt_gate_port ports[8];
  longint min_sleep = 10000;

  function automatic void reset();
    for (int p = 0; p < 8; p++) ports[p] = new(p);
    min_sleep = 10000;
  endfunction

  // A time step from before to now. A swap taken at the realignment is placed at the step,
  // because a port may end its realignment well before its bound of 100 (p + 1) core cycles and
  // its outputs are not judged while it realigns.
  function automatic void step_all(longint prior, longint now);
    for (int p = 0; p < 8; p++) if (ports[p] != null) ports[p].step(prior, now, now);
  endfunction

  // Mirror of an APB write into the gate and sleep registers
  function automatic void reg_write(bit [15:0] address, bit [31:0] value, longint now);
    int p;
    if (address == 16'h003C) begin
      min_sleep = value[23:0];
      return;
    end
    if (address < GATE_BLOCK || address >= GATE_BLOCK + 8 * GATE_STRIDE) return;
    p = (address - GATE_BLOCK) / GATE_STRIDE;
    if (ports[p] == null) reset();
    ports[p].admin.min_sleep = min_sleep;
    ports[p].reg_write((address - GATE_BLOCK) % GATE_STRIDE, value, now);
  endfunction

  // Client-side monitor state
  typedef struct {
    int port;
    int klass;
    real offered;
    real first;
    longint opening;
  } express_start_t;

  typedef struct {
    real start;
    real stop;
  } edge_span_t;

  real ptp_offset_ns = 0.0;
  real exempt_until[8];
  real express_first[8][$];
  express_start_t express_starts[$];
  edge_span_t hold_seen[8][$];
  edge_span_t lpi_seen[8][$];
  int violations = 0;
  int wire_checks = 0;
  int port_checks[8];

  // Wire spans of the express frames, for the preemptable frames they preempt
  edge_span_t express_wire[8][$];
  real worst_close_margin = 1.0e9;

  // First-beat presentations at the clients, by port and path, in simulation time
  real presented[8][2][$];

  function automatic real ptp_at(real sim_ns);
    return sim_ns + ptp_offset_ns;
  endfunction

  function automatic pgt_gate_port port_model(int port);
    if (ports[port] == null) reset();
    return ports[port];
  endfunction

  // A step makes frames started around it exempt until every port has realigned
  function automatic void exempt(real until_sim_ns);
    for (int p = 0; p < 8; p++) exempt_until[p] = until_sim_ns;
  endfunction

  function automatic real edge_tolerance(int port);
    return port < 2 ? 12.8 : 16.0;
  endfunction

  // An express frame occupies the wire only while its gate is open
  function automatic string check_express(int port, int klass, real offered_sim, real first_sim,
                                          int length);
    pgt_gate_port model = port_model(port);
    real guard = edge_tolerance(port);
    real first = ptp_at(first_sim);
    real stop = first + wire_ns(length, port < 2 ? 0.8 : 8.0);
    longint probe = longint'(first + guard);
    longint close;
    express_first[port].push_back(ptp_at(offered_sim));
    express_wire[port].push_back('{first, stop});
    model.on_wire.push_back('{longint'(ptp_at(offered_sim)), longint'($ceil(ptp_at($realtime)))});
    if (!model.enabled || first_sim < exempt_until[port]) return "";
    wire_checks++;
    port_checks[port]++;
    express_starts.push_back('{port, klass, ptp_at(offered_sim), first,
                               model.gate(klass, probe) ? model.open_since(klass, probe) : NEVER});
    if (!model.gate(klass, probe))
      return $sformatf("express class %0d frame starts %0.1f ns before its gate opens", klass,
                       real'(model.opening(klass, probe)) - first);
    close = model.close_time(klass, probe);
    if (close != NEVER && real'(close) - stop < worst_close_margin)
      worst_close_margin = real'(close) - stop;
    if (close != NEVER && stop > real'(close) + guard)
      return $sformatf("express class %0d frame of %0d bytes crosses its close by %0.1f ns", klass,
                       length, stop - real'(close));
    return "";
  endfunction

  // A preemptable frame starts with its gate open and hold low, and its guarded part fits
  function automatic string check_preempt(int port, int klass, real first_sim, int length,
                                          bit preemption);
    pgt_gate_port model = port_model(port);
    real guard = edge_tolerance(port);
    real byte_ns = port < 2 ? 0.8 : 8.0;
    real first = ptp_at(first_sim);
    real wire_time = wire_ns(length, byte_ns);
    real guarded;
    longint probe = longint'(first + guard);
    longint deadline;
    bit whole;
    model.on_wire.push_back('{longint'(first), longint'($ceil(ptp_at($realtime)))});
    if (!model.enabled || first_sim < exempt_until[port]) return "";
    wire_checks++;
    port_checks[port]++;
    if (!model.gate(klass, probe))
      return $sformatf("preemptable class %0d frame starts with its gate closed", klass);
    if (model.hold(longint'(first - guard)) && model.hold(probe))
      return $sformatf("preemptable class %0d frame starts while hold is high", klass);
    deadline = model.close_time(klass, probe);
    if (!model.hold(probe) && model.until_hold(probe) < UNTIL_LIMIT &&
        probe + model.until_hold(probe) < deadline)
      deadline = probe + model.until_hold(probe);
    whole = !preemption || model.close_lpi(klass, longint'(first - model.lead_ns));
    guarded = whole ? wire_time : (wire_time < 123 * byte_ns ? wire_time : 123 * byte_ns);
    if (deadline != NEVER && first + guarded > real'(deadline) + guard)
      return $sformatf("preemptable class %0d frame of %0d bytes (%s rule) ends %0.1f ns after its deadline",
                       klass, length, whole ? "whole-frame" : "relaxed",
                       first + guarded - real'(deadline));

    // Count the express frames sent ahead of the end of its guarded part
    while (express_wire[port].size() != 0 && express_wire[port][0].stop < first - 1.0e6)
      void'(express_wire[port].pop_front());
    if (deadline != NEVER) begin
      real projected = first + guarded;
      foreach (express_wire[port][i])
      if (express_wire[port][i].start >= first && express_wire[port][i].start < projected)
        projected += express_wire[port][i].stop - express_wire[port][i].start;
      if (projected > real'(deadline) + guard)
        return $sformatf("preemptable class %0d frame of %0d bytes (%s rule) has its guarded part end %0.1f ns after its deadline with the express frames sent ahead of it",
                         klass, length, whole ? "whole-frame" : "relaxed",
                         projected - real'(deadline));
    end
    return "";
  endfunction

  // A paused fragment resumes only after hold falls
  function automatic string check_resume(int port, real resume_sim);
    pgt_gate_port model = port_model(port);
    real guard = edge_tolerance(port);
    real at = ptp_at(resume_sim);
    if (!model.enabled || resume_sim < exempt_until[port]) return "";
    if (model.hold(longint'(at - guard)) && model.hold(longint'(at + guard)))
      return "preemptable fragment resumes while hold is high";
    return "";
  endfunction

  // A frame's first beat is presented on a client
  function automatic void present(int port, int path, real at_sim);
    presented[port][path].push_back(at_sim);
  endfunction

  // A preemptable frame is presented only after every express frame of its port whose start was
  // taken in an earlier core cycle has presented its first beat, and one port cycle later at the
  // earliest. The caller gives the times at which the port's starts were taken on each path.
  // Starts and presentations are paired in order from a time at which both paths of the port
  // were idle, with no frame of the port aborted since. Returns the first violation,
  // the number of preemptable frames judged and the smallest lead of the express presentation
  // over the preemptable one, in ns (1.0e9 when no preemptable frame had an express start
  // before it).
  function automatic string check_order(int port, real from_sim, real express_taken[$],
                                        real preempt_taken[$], output int judged,
                                        output real least_lead);
    real express_seen[$];
    real preempt_seen[$];
    real period = port < 2 ? 6.4 : 8.0;
    int earlier = 0;
    string problem = "";
    judged = 0;
    least_lead = 1.0e9;
    foreach (presented[port][0][i]) if (presented[port][0][i] >= from_sim)
      express_seen.push_back(presented[port][0][i]);
    foreach (presented[port][1][i]) if (presented[port][1][i] >= from_sim)
      preempt_seen.push_back(presented[port][1][i]);
    if (preempt_seen.size() > preempt_taken.size())
      return $sformatf("%0d preemptable frames presented for %0d starts", preempt_seen.size(),
                       preempt_taken.size());
    foreach (preempt_seen[k]) begin
      real lead;
      while (earlier < express_taken.size() && express_taken[earlier] < preempt_taken[k])
        earlier++;
      judged++;
      if (earlier == 0) continue;
      if (earlier > express_seen.size()) begin
        if (problem == "")
          problem = $sformatf("preemptable frame %0d presented at %0.1f ns before the express frame started at %0.1f ns, whose first beat never came",
                              k, ptp_at(preempt_seen[k]), ptp_at(express_taken[earlier-1]));
        continue;
      end
      lead = preempt_seen[k] - express_seen[earlier-1];
      if (lead < least_lead) least_lead = lead;
      if (lead < period - 0.5 && problem == "")
        problem = $sformatf("preemptable frame %0d presented at %0.1f ns, %0.1f ns after the first beat of express frame %0d at %0.1f ns, whose start was taken before its own",
                            k, ptp_at(preempt_seen[k]), lead, earlier - 1,
                            ptp_at(express_seen[earlier-1]));
    end
    return problem;
  endfunction

  // Absolute nanoseconds of an 80-bit PTP time
  function automatic longint ptp_ns(bit [79:0] time_value);
    return longint'(time_value[79:32]) * NS_PER_SECOND + longint'(time_value[31:0]);
  endfunction

  // Wire time of a frame of a client length at a byte time
  function automatic real wire_ns(int length, real byte_ns);
    return real'((length > 60 ? length : 60) + 24) * byte_ns;
  endfunction

endpackage
