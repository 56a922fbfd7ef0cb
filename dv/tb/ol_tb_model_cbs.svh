  // shaper parameters from one commit on
  typedef struct {
    longint at;
    longint slope;
    longint hi;
    longint lo;
    bit enable;
  } cbs_param_t;

  // one frame of a shaped queue as it left: cycles of its first and last frame byte
  typedef struct {
    longint first;
    longint last;
    int bytes;
  } cbs_sent_t;

  typedef struct {
    longint from;
    longint to;
    longint value;
    string what;
  } cbs_read_t;

  // Credit of one shaped queue replayed from the frames that left its port,
  // by the rules of the interface specification. Bytes of a frame are
  // charged evenly from its first to its last byte, and the 20 bytes of
  // overhead with the last one. Reads are checked against the credit over
  // the cycles in which the read may have sampled it.
  class ol_cbs_credit_model;
    cbs_param_t params[$];
    cbs_sent_t frames[$];
    longint busy_from[$];
    longint busy_to[$];
    cbs_read_t reads[$];
    real lowest;
    real highest;

    function void commit(longint at, longint slope, longint hi, longint lo, bit enable);
      params.push_back('{at, slope, hi, lo, enable});
    endfunction

    // the queue holds a frame from one cycle to the other
    function void backlog(longint from, longint to);
      busy_from.push_back(from);
      busy_to.push_back(to);
    endfunction

    function void sent(longint first, longint last, int bytes);
      frames.push_back('{first, last, bytes});
    endfunction

    function void read(longint from, longint to, longint value, string what);
      reads.push_back('{from, to, value, what});
    endfunction

    // replays the credit and returns the number of reads it cannot explain
    function int check(real tolerance, int max_report = 10);
      longint times[$];
      longint unique_times[$];
      real credit = 0.0;
      int param_index = -1;
      int frame_index = 0;
      int busy_index = 0;
      int read_index = 0;
      int errors = 0;
      real read_low[$], read_high[$];
      frames.sort(x) with (x.first);
      reads.sort(x) with (x.from);
      foreach (params[i]) times.push_back(params[i].at);
      foreach (busy_from[i]) begin
        times.push_back(busy_from[i]);
        times.push_back(busy_to[i] + 1);
      end
      foreach (frames[i]) begin
        times.push_back(frames[i].first);
        times.push_back(frames[i].last);
        times.push_back(frames[i].last + 1);
      end
      foreach (reads[i]) begin
        times.push_back(reads[i].from);
        times.push_back(reads[i].to);
        read_low.push_back(1.0e30);
        read_high.push_back(-1.0e30);
      end
      times.sort();
      foreach (times[i]) if (unique_times.size() == 0 || unique_times[$] != times[i]) unique_times.push_back(times[i]);
      lowest = 1.0e30;
      highest = -1.0e30;

      // constant update between consecutive event times
      for (int k = 0; k < unique_times.size(); k++) begin
        longint now = unique_times[k];
        longint span = k + 1 < unique_times.size() ? unique_times[k+1] - now : 1;
        real charge = 0.0;
        bit busy = 0;
        while (param_index + 1 < params.size() && params[param_index+1].at <= now) begin
          param_index++;
          if (!params[param_index].enable) credit = 0.0;
        end

        // credit after the update of the cycle before: the value a read sees
        while (read_index < reads.size() && reads[read_index].to < now) read_index++;
        for (int i = read_index; i < reads.size() && reads[i].from <= now; i++) begin
          if (now > reads[i].to) continue;
          if (credit < read_low[i]) read_low[i] = credit;
          if (credit > read_high[i]) read_high[i] = credit;
        end
        if (param_index < 0 || !params[param_index].enable) begin
          credit = 0.0;
          continue;
        end
        while (frame_index < frames.size() && frames[frame_index].last < now) frame_index++;
        if (frame_index < frames.size() && now >= frames[frame_index].first) begin
          busy = 1;
          charge = real'(frames[frame_index].bytes) / real'(frames[frame_index].last - frames[frame_index].first + 1);
          if (now == frames[frame_index].last) charge += real'(CHARGE_OVERHEAD);
        end
        while (busy_index < busy_from.size() && busy_to[busy_index] < now) busy_index++;
        if (busy_index < busy_from.size() && now >= busy_from[busy_index]) busy = 1;
        if (busy) credit += real'(span) * (real'(params[param_index].slope) - charge * 65536.0);
        else if (credit > 0.0) credit = 0.0;
        else begin
          credit += real'(span) * real'(params[param_index].slope);
          if (credit > 0.0) credit = 0.0;
        end
        if (credit > real'(params[param_index].hi)) credit = real'(params[param_index].hi);
        if (credit < real'(params[param_index].lo)) credit = real'(params[param_index].lo);
        if (credit < lowest) lowest = credit;
        if (credit > highest) highest = credit;
      end

      foreach (reads[i]) begin
        if (real'(reads[i].value) >= read_low[i] - tolerance && real'(reads[i].value) <= read_high[i] + tolerance)
          continue;
        errors++;
        if (errors <= max_report)
          tb_error($sformatf("%s: CBS_CREDIT read %0d between cycles %0d and %0d, model %0.0f to %0.0f (tolerance %0.0f)",
                             reads[i].what, reads[i].value, reads[i].from, reads[i].to, read_low[i], read_high[i],
                             tolerance));
      end
      return errors;
    endfunction
  endclass

  // Bound on consecutive frames of a shaped stream with no other frame
  // between them. A frame is taken with credit of zero or more and the credit
  // is at most hiCredit when the run starts. Each frame of c bytes charged
  // takes c from the credit and earns slope for c / line cycles, so after k
  // frames the credit has fallen by k * c * (1 - slope / line).
  function automatic int cbs_run_bound(real hi_bytes, real slope_bytes, real line_bytes, int charged,
                                       real extra_bytes);
    real fall = real'(charged) * (1.0 - slope_bytes / line_bytes);
    if (fall <= 0.0) return 1 << 30;
    return int'($floor((hi_bytes + extra_bytes) / fall)) + 1;
  endfunction

  // A recovery stream whose last passed frame was at one cycle, and
  // duplicates of that number offered through its reset window. The stream
  // resets once in the window, the first frame decided after the reset
  // passes and every other one is discarded.
  class ol_frer_window_model;
    int reset_ticks;
    int guard = 64;
    longint last_pass;
    longint offered[$];
    int marks[$];
    // counters expected so far: passed, discarded, resets
    int unsigned passed;
    int unsigned discarded;
    int unsigned resets;

    function new(int ticks);
      reset_ticks = ticks;
    endfunction

    function longint window_low();
      return last_pass + longint'(reset_ticks) * FRER_TICK;
    endfunction

    function longint window_high();
      return window_low() + FRER_TICK + FRER_SWEEP;
    endfunction

    function void first_pass(longint at);
      last_pass = at;
      passed++;
    endfunction

    function void offer(longint at, int mark);
      offered.push_back(at);
      marks.push_back(mark);
    endfunction

    // Judges one window from the marks that left. Returns the mark that
    // passed, or -1 after reporting the error.
    function int judge(int left[$], string what);
      int pass_index = -1;
      longint at;
      if (left.size() != 1) begin
        tb_error($sformatf("%s: %0d frames passed in the reset window of the pass at %0d, expected 1", what,
                           left.size(), last_pass));
        return -1;
      end
      foreach (marks[i]) if (marks[i] == left[0]) pass_index = i;
      if (pass_index < 0) begin
        tb_error($sformatf("%s: passed mark %0d was not offered in this window", what, left[0]));
        return -1;
      end
      at = offered[pass_index];
      if (at < window_low() - guard || at > window_high() + guard)
        tb_error($sformatf("%s: frame %0d passed %0d cycles after the last pass, reset window %0d to %0d", what,
                           left[0], at - last_pass, window_low() - last_pass, window_high() - last_pass));
      $display("%s: frame %0d of %0d passed, %0d cycles after the last pass (window %0d to %0d)", what, pass_index,
               offered.size(), at - last_pass, window_low() - last_pass, window_high() - last_pass);
      passed++;
      resets++;
      discarded += offered.size() - 1;
      last_pass = at;
      offered.delete();
      marks.delete();
      return left[0];
    endfunction
  endclass
