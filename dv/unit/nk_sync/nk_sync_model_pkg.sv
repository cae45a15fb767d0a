// ============================================================================
// nk_sync_model_pkg.sv : reference model of the synchronization unit
// ============================================================================

package nk_sync_model_pkg;

  import nk_pkg::*;

  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int ST_INTEGRATE = 0;
  localparam int ST_COLDSTART = 1;
  localparam int ST_TENTATIVE = 2;
  localparam int ST_SYNC = 3;

  localparam longint Q16 = 65536;

  // Launch and correction values are whole ns taken from 2^-16 ns sums
  localparam longint NS_TOLERANCE = 1;

  localparam int RATE_LIMIT = 'h369D03;
  localparam longint RATE_STEP_LIMIT = 1 << 19;

  // Register offsets inside BLK_SYNC
  localparam int R_CTRL = 'h00;
  localparam int R_STATUS = 'h04;
  localparam int R_PERIOD = 'h08;
  localparam int R_K = 'h0C;
  localparam int R_THRESH = 'h10;
  localparam int R_MAX_TX_DELAY = 'h14;
  localparam int R_ACC_WINDOW = 'h18;
  localparam int R_COMP_DELAY = 'h1C;
  localparam int R_TIMERS = 'h20;
  localparam int R_PORTS = 'h24;
  localparam int R_CP_VL = 'h28;
  localparam int R_SRC_MAC_LO = 'h2C;
  localparam int R_SRC_MAC_HI = 'h30;
  localparam int R_INTEG_CYCLE = 'h34;
  localparam int R_LAST_CORR = 'h38;
  localparam int R_OUTSIDE = 'h3C;
  localparam int R_REINT = 'h40;
  localparam int R_BIAS = 'h44;
  localparam int R_LAST = 'h44;

  // ==========================================================================
  // Records and expectations
  // ==========================================================================

  // A received frame with its permanence point in the current time base
  typedef struct {
    int     port;
    int     vl;
    int     ftype;
    int     master;
    int     cycle;
    int     membership;
    longint pp;
  } sm_rec_t;

  typedef struct {
    int     ftype;
    int     cycle;
    int     membership;
    longint launch;
  } sm_gen_t;

  typedef struct {
    sm_gen_t frames[$];
    bit      offset_expected;
    longint  offset;
    longint  offset_slack;
    bit      step_expected;
    longint  step;
    longint  step_slack;
    bit      rate_expected;
    int      rate;
    int      outside;
    sm_rec_t outside_recs[$];
  } sm_expect_t;

  function automatic int popcount8(int value);
    int count;
    count = 0;
    for (int i = 0; i < 8; i++) if (value[i]) count++;
    return count;
  endfunction

  function automatic longint abs64(longint value);
    return (value < 0) ? -value : value;
  endfunction


  // ==========================================================================
  // Model
  // ==========================================================================

  class nk_sync_model;

    // Registers
    bit                 enable;
    bit                 cm;
    bit                 rate_en;
    int unsigned        period;
    int                 k;
    int                 int_thresh;
    int                 cs_thresh;
    int                 sync_thresh;
    int unsigned        max_tx_delay;
    int unsigned        acc_window;
    int unsigned        comp_delay;
    int                 listen_timeout;
    int                 cs_window;
    int                 tentative_timeout;
    int                 clique_cycles;
    int                 sync_ports;
    int                 cp_vl;
    bit          [31:0] src_mac_lo;
    bit          [15:0] src_mac_hi;

    // Protocol state
    int                 state;
    int                 members;
    int                 membership;
    bit                 full;
    int                 fails;
    int                 timer;
    int                 cs_seen;
    int                 cs_left;
    longint             collection;
    int unsigned        outside_count;
    int unsigned        reintegrations;
    int                 last_correction;
    int                 rate_value;
    // Bias estimate of the CM at 2^-16 ns, and its count of full collections
    longint             bias;
    int                 bias_count;

    // Collection numbering from local time
    longint             open_collection;
    longint             last_closed;
    bit                 closed_any;
    bit                 renumber_due;
    longint             close_log_number[$];
    longint             close_log_at[$];
    // First close of the numbering now in force
    int                 close_log_start;

    function new();
      reset();
    endfunction

    function void reset();
      enable            = 0;
      cm                = 0;
      rate_en           = 0;
      period            = 20000;
      k                 = 0;
      int_thresh        = 2;
      cs_thresh         = 2;
      sync_thresh       = 2;
      max_tx_delay      = 0;
      acc_window        = 0;
      comp_delay        = 0;
      listen_timeout    = 2;
      cs_window         = 3;
      tentative_timeout = 2;
      clique_cycles     = 2;
      sync_ports        = 0;
      cp_vl             = 0;
      src_mac_lo        = 0;
      src_mac_hi        = 0;
      state             = ST_INTEGRATE;
      members           = 0;
      membership        = 0;
      full              = 0;
      fails             = 0;
      timer             = listen_timeout;
      cs_seen           = 0;
      cs_left           = 0;
      collection        = 0;
      outside_count     = 0;
      reintegrations    = 0;
      last_correction   = 0;
      rate_value        = 0;
      bias              = 0;
      bias_count        = 0;
      open_collection   = 0;
      last_closed       = 0;
      closed_any        = 0;
      renumber_due      = 0;
      close_log_number.delete();
      close_log_at.delete();
      close_log_start   = 0;
    endfunction

    // SYNCED follows the last collection in SYNC that was full
    function bit synced();
      return state == ST_SYNC && full;
    endfunction

    // A count that can carry a midpoint: 2k + 1 and SYNC_THRESH masters on
    // the CM, SYNC_THRESH CP members on a client
    function bit is_full(int count);
      if (cm) return count >= 2 * k + 1 && count >= sync_thresh;
      return count >= sync_thresh;
    endfunction

    function bit [47:0] src_mac();
      return {src_mac_hi, src_mac_lo};
    endfunction

    // ========================================================================
    // Register rules
    // ========================================================================

    // Returns 1 when the access must be answered with SLVERR
    function bit write(int offset, bit [31:0] data);
      case (offset)
        R_CTRL: begin
          if (data[0] != enable || data[1] != cm) begin
            enter_integrate();
            clear_bias();
            cs_seen = 0;
            cs_left = 0;
            fails   = 0;
          end
          {rate_en, cm, enable} = data[2:0];
        end
        R_PERIOD: begin
          if (data < 1000) return 1;
          if (data != period) renumber_due = 1;
          period = data;
        end
        R_K: begin
          if (data[1:0] == 2'd3) return 1;
          if (sync_thresh < 2 * int'(data[1:0]) + 1) return 1;
          k = data[1:0];
        end
        R_THRESH: begin
          if (data[3:0] < 2 || data[7:4] < 2) return 1;
          if (int'(data[11:8]) < 2 * k + 1) return 1;
          int_thresh  = data[3:0];
          cs_thresh   = data[7:4];
          sync_thresh = data[11:8];
        end
        R_MAX_TX_DELAY:                                           max_tx_delay = data;
        R_ACC_WINDOW:                                             acc_window = data;
        R_COMP_DELAY:                                             comp_delay = data;
        R_TIMERS: begin
          if (int'(data[15:8]) < int'(data[7:0]) + 1) return 1;
          listen_timeout    = data[7:0];
          cs_window         = data[15:8];
          tentative_timeout = data[23:16];
          clique_cycles     = data[31:24];
        end
        R_PORTS:                                                  sync_ports = data[7:0];
        R_CP_VL:                                                  cp_vl = data[11:0];
        R_SRC_MAC_LO:                                             src_mac_lo = data;
        R_SRC_MAC_HI:                                             src_mac_hi = data[15:0];
        R_STATUS, R_INTEG_CYCLE, R_LAST_CORR, R_OUTSIDE, R_REINT, R_BIAS: ;
        default:                                                  return 1;
      endcase
      return 0;
    endfunction

    // Registers with a value fixed by the rules alone; status reads come
    // from status()
    function bit read(int offset, output bit [31:0] data);
      data = 0;
      case (offset)
        R_CTRL: data = {29'd0, rate_en, cm, enable};
        R_PERIOD: data = period;
        R_K: data = 32'(k);
        R_THRESH: data = {20'd0, 4'(sync_thresh), 4'(cs_thresh), 4'(int_thresh)};
        R_MAX_TX_DELAY: data = max_tx_delay;
        R_ACC_WINDOW: data = acc_window;
        R_COMP_DELAY: data = comp_delay;
        R_TIMERS:
        data = {8'(clique_cycles), 8'(tentative_timeout), 8'(cs_window), 8'(listen_timeout)};
        R_PORTS: data = 32'(sync_ports);
        R_CP_VL: data = 32'(cp_vl);
        R_SRC_MAC_LO: data = src_mac_lo;
        R_SRC_MAC_HI: data = {16'd0, src_mac_hi};
        R_STATUS: data = status();
        R_INTEG_CYCLE: data = {16'd0, 16'(collection % 65536)};
        R_LAST_CORR: data = last_correction;
        R_OUTSIDE: data = outside_count;
        R_REINT: data = reintegrations;
        R_BIAS: data = bias_register();
        default: return 1;
      endcase
      return 0;
    endfunction

    // SYNC_BIAS, saturated to 32 bits
    function bit [31:0] bias_register();
      if (bias > 64'sh7FFF_FFFF) return 32'h7FFF_FFFF;
      if (bias < -64'sh8000_0000) return 32'h8000_0000;
      return 32'(bias);
    endfunction

    function bit [31:0] status();
      return {8'd0, 8'(membership), 4'd0, 4'(members), 5'd0, synced(), 2'(state)};
    endfunction

    // ========================================================================
    // Helpers over one collection
    // ========================================================================

    function longint floor_div(longint value, longint divisor);
      longint quotient;
      quotient = value / divisor;
      if (value % divisor != 0 && value < 0) quotient--;
      return quotient;
    endfunction

    // Expected instant of cycle n for a frame type, 2^-16 ns
    function longint expected_point(longint n, int ftype);
      longint offset;
      offset = (ftype == SYNC_TYPE_IN || ftype == SYNC_TYPE_CS) ? longint'(max_tx_delay) :
          2 * longint'(max_tx_delay) + longint'(comp_delay);
      return (n * longint'(period) + offset) * Q16;
    endfunction

    // Cycle of a frame: the one with its cycle number nearest to c
    function longint frame_cycle(longint c, int field);
      int difference;
      difference = (field - int'(c % 65536)) & 16'hFFFF;
      if (difference >= 32768) difference -= 65536;
      return c + difference;
    endfunction

    function longint implied_step(longint c, sm_rec_t item);
      return expected_point(frame_cycle(c, item.cycle), item.ftype) - item.pp;
    endfunction

    function bit in_window(longint c, sm_rec_t item);
      return item.cycle == int'(c % 65536) &&
          abs64(item.pp - expected_point(c, item.ftype)) <= longint'(acc_window) * Q16;
    endfunction

    // First frame of each master index among the types the node takes
    function void taken_frames(sm_rec_t recs[$], output sm_rec_t taken[$]);
      int seen;
      seen = 0;
      taken.delete();
      foreach (recs[i]) begin
        bit wanted;
        if (cm) begin
          wanted = recs[i].ftype == SYNC_TYPE_IN
              || (recs[i].ftype == SYNC_TYPE_CS && state == ST_COLDSTART);
        end else begin
          wanted = recs[i].ftype == SYNC_TYPE_CP;
        end
        if (wanted && !seen[recs[i].master]) begin
          seen[recs[i].master] = 1'b1;
          taken.push_back(recs[i]);
        end
      end
    endfunction

    // Largest group of IN frames whose implied steps lie within ACC_WINDOW
    // of each other, the one with the smaller steps on a tie
    function int best_group(longint c, sm_rec_t recs[$], output sm_rec_t group[$],
                            output longint step_ns, output longint group_cycle);
      int     best_count;
      int     best_mask;
      longint best_low;
      best_count  = 0;
      best_mask   = 0;
      best_low    = 0;
      step_ns     = 0;
      group_cycle = c;
      group.delete();
      foreach (recs[i]) begin
        sm_rec_t candidate[$];
        longint  low;
        longint  high;
        int      mask;
        if (recs[i].ftype != SYNC_TYPE_IN) continue;
        low  = implied_step(c, recs[i]);
        high = low;
        mask = 0;
        foreach (recs[j]) begin
          longint step;
          if (recs[j].ftype != SYNC_TYPE_IN) continue;
          step = implied_step(c, recs[j]);
          if (step >= low && step - low <= longint'(acc_window) * Q16) begin
            mask[recs[j].master] = 1'b1;
            candidate.push_back(recs[j]);
            if (step > high) high = step;
          end
        end
        if (candidate.size() > best_count || (candidate.size() == best_count && low < best_low))
        begin
          best_count  = candidate.size();
          best_mask   = mask;
          best_low    = low;
          group       = candidate;
          step_ns     = floor_div(low + high + Q16, 2 * Q16);
          group_cycle = frame_cycle(c, candidate[0].cycle);
        end
      end
      // The cycle follows from the first frame of the group in arrival order
      foreach (recs[i]) begin
        if (best_mask[recs[i].master] && recs[i].ftype == SYNC_TYPE_IN) begin
          group_cycle = frame_cycle(c, recs[i].cycle);
          break;
        end
      end
      return best_mask;
    endfunction

    function longint round_ns(longint value_q16);
      return floor_div(value_q16 + Q16 / 2, Q16);
    endfunction

    function void enter_integrate();
      state = ST_INTEGRATE;
      timer = listen_timeout;
    endfunction

    // Every step of local time, every change of state and every join clear
    // the bias estimate and its count
    function void clear_bias();
      bias       = 0;
      bias_count = 0;
    endfunction

    function void add_rate(longint correction_q16, inout sm_expect_t expected);
      int     log2_period;
      longint increment;
      longint sum;
      if (!rate_en) return;
      log2_period = 0;
      for (int b = 0; b < 32; b++) if (period[b]) log2_period = b;
      increment = (correction_q16 <<< 13) >>> log2_period;
      if (increment > RATE_STEP_LIMIT) increment = RATE_STEP_LIMIT;
      if (increment < -RATE_STEP_LIMIT) increment = -RATE_STEP_LIMIT;
      sum = longint'(rate_value) + increment;
      if (sum > RATE_LIMIT) sum = RATE_LIMIT;
      if (sum < -RATE_LIMIT) sum = -RATE_LIMIT;
      rate_value             = int'(sum);
      expected.rate_expected = 1;
      expected.rate          = rate_value;
    endfunction

    // ========================================================================
    // Collection numbering
    // ========================================================================

    // Close of collection n in local time, ns
    function longint close_instant(longint n);
      longint offset;
      offset = cm ? longint'(max_tx_delay) + longint'(acc_window) + 1000 :
          2 * longint'(max_tx_delay) + longint'(comp_delay) + longint'(acc_window) + 1000;
      return n * longint'(period) + offset;
    endfunction

    // First collection whose close lies ahead of local time
    function longint close_ahead(longint local_ns);
      return floor_div(local_ns - close_instant(0), longint'(period)) + 1;
    endfunction

    // Local time moved on by one core cycle, which passes at most one close
    function void time_passed(longint local_ns);
      if (local_ns < close_instant(open_collection)) return;
      close_log_number.push_back(open_collection);
      close_log_at.push_back(close_instant(open_collection));
      last_closed = open_collection;
      closed_any  = 1;
      open_collection++;
    endfunction

    // A step resumes after the last close, or with the first close ahead
    // when the step passed it
    function void time_stepped(longint local_ns);
      open_collection = close_ahead(local_ns);
      if (closed_any && open_collection <= last_closed) open_collection = last_closed + 1;
    endfunction

    // A new period numbers the cycles afresh and forgets the last close
    function void renumber(longint local_ns);
      closed_any      = 0;
      open_collection = close_ahead(local_ns);
      renumber_due    = 0;
      close_log_start = close_log_number.size();
    endfunction

    // ========================================================================
    // One collection
    // ========================================================================

    // recs holds the frames received during collection c, with permanence
    // points in the time base in force when it closed
    function void cycle_end(sm_rec_t recs[$], longint c, output sm_expect_t expect_out);
      sm_expect_t expected;
      expected.offset_expected = 0;
      expected.offset          = 0;
      expected.offset_slack    = 0;
      expected.step_expected   = 0;
      expected.step            = 0;
      expected.step_slack      = 0;
      expected.rate_expected   = 0;
      expected.rate            = 0;
      expected.outside         = 0;
      collection               = c;
      if (enable) begin
        int state_before;
        state_before = state;
        if (cm) cm_cycle(recs, c, expected);
        else client_cycle(recs, c, expected);
        if (state != state_before) clear_bias();
      end
      expect_out = expected;
    endfunction

    // Compression master
    function void cm_cycle(sm_rec_t recs[$], longint c, inout sm_expect_t expected);
      sm_rec_t taken       [$];
      sm_rec_t own         [$];
      sm_rec_t others      [$];
      sm_rec_t group       [$];
      int      group_mask;
      int      own_mask;
      longint  step;
      longint  group_cycle;

      taken_frames(recs, taken);
      own_mask = 0;
      foreach (taken[i]) begin
        if (taken[i].ftype != SYNC_TYPE_IN) continue;
        if (in_window(c, taken[i])) begin
          own.push_back(taken[i]);
          own_mask[taken[i].master] = 1'b1;
        end else begin
          others.push_back(taken[i]);
        end
      end

      case (state)
        ST_INTEGRATE, ST_COLDSTART: begin
          group_mask = best_group(c, taken, group, step, group_cycle);
          if (group.size() >= int_thresh) begin
            take_group(group.size(), group_mask, step, group_cycle, expected);
          end else if (state == ST_COLDSTART) begin
            coldstart(taken, c, expected);
          end else if (timer == 0) begin
            state   = ST_COLDSTART;
            cs_seen = 0;
            cs_left = 0;
          end else begin
            timer--;
          end
        end

        ST_TENTATIVE: begin
          count_outside(others, expected);
          members    = own.size();
          membership = own_mask;
          full       = is_full(own.size());
          if (full) begin
            state = ST_SYNC;
            fails = 0;
            clear_bias();
            midpoint_cycle(own, own_mask, c, 1'b1, expected);
          end else if (timer == 0) begin
            state   = ST_COLDSTART;
            cs_seen = 0;
            cs_left = 0;
          end else begin
            timer--;
          end
        end

        ST_SYNC: begin
          count_outside(others, expected);
          group_mask = best_group(c, others, group, step, group_cycle);
          if (group.size() > own.size() && group.size() >= int_thresh) begin
            take_group(group.size(), group_mask, step, group_cycle, expected);
          end else begin
            members    = own.size();
            membership = own_mask;
            full       = is_full(own.size());
            if (full) fails = 0;
            else fails++;
            if (fails >= clique_cycles) begin
              enter_integrate();
              reintegrations++;
            end else begin
              midpoint_cycle(own, own_mask, c, 1'b0, expected);
            end
          end
        end
        default: ;
      endcase
    endfunction

    // CP of one collection and its midpoint. The CM's clock is the network's
    // reference, so it makes no correction in SYNC and its CP goes at
    // E + COMP_DELAY. B is loaded and updated only by full collections in
    // SYNC after the one that enters.
    function void midpoint_cycle(sm_rec_t own[$], int own_mask, longint c, bit entering,
                                 inout sm_expect_t expected);
      longint  deviations[$];
      longint  midpoint;
      longint  limit;
      bit      formed;
      sm_gen_t frame;
      int      n;
      n = own.size();
      // Sorted by insertion, because the simulator's queue sort treats the
      // values as unsigned
      foreach (own[i]) begin
        longint value;
        int     place;
        value = own[i].pp - expected_point(c, SYNC_TYPE_IN);
        place = 0;
        while (place < deviations.size() && deviations[place] <= value) place++;
        deviations.insert(place, value);
      end
      formed     = n >= 2 * k + 1 && n > 0;
      // Kept at 2^-16 ns, a half unit rounded up
      midpoint   = formed ? (deviations[k] + deviations[n-1-k] + 1) >>> 1 : 0;

      frame = '{default: 0};
      frame.ftype = SYNC_TYPE_CP;
      frame.cycle = int'(c % 65536);
      frame.membership = own_mask;
      frame.launch = expected_point(c, SYNC_TYPE_IN) / Q16 + longint'(comp_delay);
      expected.frames.push_back(frame);

      // Bias estimate after the collection
      if (formed && full && !entering) begin
        limit = longint'(acc_window) * Q16;
        case (bias_count)
          0: bias_count = 1;
          1: begin
            bias       = midpoint;
            bias_count = 2;
          end
          default: bias = bias + ((midpoint - bias) >>> 6);
        endcase
        if (bias > limit) bias = limit;
        if (bias < -limit) bias = -limit;
      end
    endfunction

    // Step to a group of agreeing IN frames and send the CP of its cycle
    function void take_group(int count, int group_mask, longint step, longint group_cycle,
                             inout sm_expect_t expected);
      sm_gen_t frame;
      clear_bias();
      expected.step_expected = 1;
      expected.step          = step;
      last_correction        = int'(step);
      state                  = ST_SYNC;
      fails                  = 0;
      members                = count;
      membership             = group_mask;
      full                   = is_full(count);
      frame                  = '{default: 0};
      frame.ftype            = SYNC_TYPE_CP;
      frame.cycle            = int'(group_cycle % 65536);
      frame.membership       = group_mask;
      frame.launch           = group_cycle * longint'(period) + max_tx_delay + comp_delay;
      expected.frames.push_back(frame);
    endfunction

    // Cold start window and CA
    function void coldstart(sm_rec_t taken[$], longint c, inout sm_expect_t expected);
      sm_gen_t frame;
      foreach (taken[i]) begin
        if (taken[i].ftype == SYNC_TYPE_CS) begin
          if (cs_left == 0) cs_left = cs_window;
          cs_seen[taken[i].master] = 1'b1;
        end
      end
      if (popcount8(cs_seen) >= cs_thresh) begin
        frame            = '{default: 0};
        frame.ftype      = SYNC_TYPE_CA;
        frame.cycle      = int'(c % 65536);
        frame.membership = cs_seen;
        frame.launch     = c * longint'(period) + max_tx_delay + comp_delay;
        expected.frames.push_back(frame);
        state   = ST_TENTATIVE;
        timer   = tentative_timeout;
        cs_seen = 0;
        cs_left = 0;
      end else if (cs_left > 0) begin
        cs_left--;
        if (cs_left == 0) cs_seen = 0;
      end
    endfunction

    function void count_outside(sm_rec_t others[$], inout sm_expect_t expected);
      foreach (others[i]) begin
        expected.outside++;
        expected.outside_recs.push_back(others[i]);
        outside_count++;
      end
    endfunction

    // Client
    function void client_cycle(sm_rec_t recs[$], longint c, inout sm_expect_t expected);
      sm_rec_t taken     [$];
      sm_rec_t others    [$];
      int      count;
      int      own_count;
      bit      joined;

      taken_frames(recs, taken);

      case (state)
        ST_INTEGRATE: begin
          foreach (taken[i]) begin
            if (popcount8(taken[i].membership) >= int_thresh) begin
              take_cp(taken[i], c, expected);
              break;
            end
          end
        end
        ST_SYNC: begin
          sm_rec_t own[$];
          foreach (taken[i]) begin
            if (in_window(c, taken[i])) own.push_back(taken[i]);
            else others.push_back(taken[i]);
          end
          count_outside(others, expected);
          count     = (own.size() > 0) ? popcount8(own[0].membership) : 0;
          own_count = (own.size() > 0) ? count : members;
          joined    = 0;
          foreach (others[i]) begin
            if (!joined && popcount8(
                    others[i].membership
                ) > own_count && popcount8(
                    others[i].membership
                ) >= int_thresh) begin
              take_cp(others[i], c, expected);
              joined = 1;
            end
          end
          if (!joined) begin
            members    = count;
            membership = (own.size() > 0) ? own[0].membership : 0;
            full       = is_full(count);
            if (full) fails = 0;
            else fails++;

            // The collection that returns the client to INTEGRATE corrects nothing
            if (fails >= clique_cycles) begin
              enter_integrate();
              reintegrations++;
            end else if (own.size() > 0) begin
              longint correction;
              correction               = expected_point(c, SYNC_TYPE_CP) - own[0].pp;
              expected.offset_expected = 1;
              expected.offset          = round_ns(correction);
              last_correction          = int'(expected.offset);
              add_rate(correction, expected);
            end
          end
        end
        default: ;
      endcase
    endfunction

    // Step to a CP; the rounding of a join is not given, so it may differ
    // by 1 ns in SYNC
    function void take_cp(sm_rec_t cp, longint c, inout sm_expect_t expected);
      expected.step_expected = 1;
      expected.step          = round_ns(implied_step(c, cp));
      expected.step_slack    = (state == ST_SYNC) ? 1 : 0;
      last_correction        = int'(expected.step);
      state                  = ST_SYNC;
      fails                  = 0;
      members                = popcount8(cp.membership);
      membership             = cp.membership;
      full                   = is_full(members);
    endfunction

  endclass

endpackage
