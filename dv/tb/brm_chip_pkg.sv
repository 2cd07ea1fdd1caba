`default_nettype none
// Chip-level testbench classes for brm_top, built on the instance model
package brm_chip_pkg;

  import brm_tb_pkg::*;

  // Chip sizes and timing
  localparam int NLanes = `BRM_N_LANES;
  localparam int LaneLinks = NLanes * NLinks;
  localparam int OutStreams = NLanes * NStreams;
  localparam int Latency = `BRM_LATENCY;
  localparam int FirstBeat = Latency - OutBeats + 1;
  localparam int SlotSpacing = EventPeriod / `BRM_N_SLOTS;
  localparam int LockQuiet = `BRM_HDR_WINDOW;
  localparam int TuserEpoch = `BRM_ID_W + `BRM_FLAG_EPOCH;
  localparam int TuserSubst = `BRM_ID_W + `BRM_FLAG_SUBST;
  localparam int TuserError = `BRM_ID_W + `BRM_FLAG_ERROR;
  localparam int TuserPlayback = `BRM_ID_W + `BRM_FLAG_PLAYBACK;
  localparam int DistStages = `BRM_D_IN;

  // Jet streams
  localparam int JetBeats = `BRM_JET_N;
  localparam int JetCands = `BRM_JET_N_CAND;
  localparam int JetFirstBeat = `BRM_JET_T_OUT_FIRST;
  localparam int JetLatency = `BRM_JET_LATENCY;
  localparam int TuserJetOverflow = `BRM_ID_W + `BRM_FLAG_JET_OVERFLOW;

  // Tau streams
  localparam int TauBeats = `BRM_TAU_N;
  localparam int TauFirstBeat = `BRM_TAU_T_OUT_FIRST;
  localparam int TauLatency = `BRM_TAU_LATENCY;
  localparam int TuserTauOverflow = `BRM_ID_W + `BRM_FLAG_TAU_OVERFLOW;

  // Chip registers
  localparam bit [15:0] RegId = 16'h0000;
  localparam bit [15:0] RegCommit = 16'h0004;
  localparam bit [15:0] RegSoftReset = 16'h0008;
  localparam bit [15:0] RegCntClear = 16'h000C;
  localparam bit [15:0] RegIrqStatus = 16'h0010;
  localparam bit [15:0] RegIrqMask = 16'h0014;
  localparam bit [15:0] RegTmErrors = 16'h0018;
  localparam bit [15:0] RegSubstituted = 16'h001C;
  localparam bit [15:0] RegOrderErrors = 16'h0020;
  localparam bit [15:0] RegDiscarded = 16'h0024;
  localparam bit [15:0] RegJetOverflow = 16'h0028;
  localparam bit [15:0] RegTauOverflow = 16'h0040;
  localparam bit [15:0] RegLinkCone = 16'h0100;
  localparam bit [15:0] RegMuonCone = 16'h0104;
  localparam bit [15:0] RegEpWindow = 16'h0108;
  localparam bit [15:0] RegResThr = 16'h0140;
  localparam bit [15:0] RegJetSeed = 16'h0180;
  localparam bit [15:0] RegJetCone = 16'h0184;
  localparam bit [15:0] RegTauSeed = 16'h0188;
  localparam bit [15:0] RegTauCone = 16'h018C;
  localparam bit [15:0] RegTauStrip = 16'h0190;
  localparam bit [15:0] RegTauIsoRel = 16'h0194;
  localparam bit [31:0] CntClearChip = 32'h0000_0100;
  localparam bit [31:0] ChipId = 32'h4252_4D31;

  // Instance registers, offsets inside the instance page
  localparam bit [11:0] InstEvents = 12'h800;
  localparam bit [11:0] InstFlagged = 12'h804;
  localparam bit [11:0] InstOverruns = 12'h808;
  localparam bit [11:0] InstStatus = 12'h80C;
  localparam bit [11:0] InstLinkErr = 12'h900;
  localparam bit [11:0] InstTrunc = 12'hA00;

  // Spy registers and memory row layout
  localparam bit [11:0] InstSpyCtrl = 12'hC00;
  localparam bit [11:0] InstSpyStatus = 12'hC04;
  localparam bit [11:0] InstSpyRecordedId = 12'hC08;
  localparam bit [11:0] InstSpyPlayLeft = 12'hC0C;
  localparam bit [11:0] InstSpyDiscarded = 12'hC10;
  localparam bit [11:0] InstSpyAddr = 12'hC14;
  localparam bit [11:0] InstSpyData = 12'hC18;
  localparam bit [31:0] SpyCapture = 32'h1;
  localparam bit [31:0] SpyPlay = 32'h2;
  localparam bit [31:0] SpyClear = 32'h4;
  localparam bit [31:0] SpyStop = 32'h8;
  localparam int SpyCountLsb = 16;
  localparam int SpyPlayWaits = 8;
  localparam int SpyDone = 8;
  localparam int SpyIdle = 0;
  localparam int SpyCapArmed = 1;
  localparam int SpyCapturing = 2;
  localparam int SpyCapFinishing = 3;
  localparam int SpyPlayArmed = 5;
  localparam int SpyPlaying = 6;
  localparam int SpyClearing = 7;
  localparam int SpyWindow = EventPeriod;
  localparam int SpyRows = 64;
  localparam int SpyRowWords = 48;
  localparam int SpyValidWord = 42;
  localparam int SpyLastWord = 43;
  localparam int SpySpareWord = 44;

  localparam int ErrCrc = 0;
  localparam int ErrFraming = 1;
  localparam int ErrId = 2;

  function automatic bit [15:0] inst_reg(int inst, bit [11:0] offset);
    return 16'(16'h1000 * (inst + 1)) + 16'(offset);
  endfunction

  function automatic bit [15:0] jet_overflow_reg(int lane);
    return RegJetOverflow + 16'(4 * lane);
  endfunction

  function automatic bit [15:0] tau_overflow_reg(int lane);
    return RegTauOverflow + 16'(4 * lane);
  endfunction

  function automatic bit [11:0] link_err_reg(int link, int kind);
    return InstLinkErr + 12'(4 * (3 * link + kind));
  endfunction

  function automatic bit [11:0] trunc_reg(int region, int kind);
    return InstTrunc + 12'(4 * (3 * region + kind));
  endfunction

  // First cycle with the new value of each counter, from the grid point of
  // the event at the chip inputs (EVENTS from the claiming header), from the
  // input cycle of a discarded live beat or of a stray header and its words,
  // and from the first null beat for SUBSTITUTED
  localparam int CountEventsAt = 5;
  localparam int CountLinkErrAt = 41;
  localparam int CountTruncAt = 93;
  localparam int CountOverrunsAt = 94;
  localparam int CountFlaggedAt = 251;
  localparam int CountSpyDiscardedAt = 5;
  localparam int CountSubstAt = 1;
  localparam int CountOrderAt = 1;
  localparam int CountTmErrorsAt = 4;
  localparam int CountDiscardedAt = 6;

  // Stray header injected after a lane's event window, from its grid point
  localparam int StrayAt = EventPeriod - 15;

  // Reset sources of a counter log
  localparam int SourceRst = 0;
  localparam int SourceSoft = 1;

  // Word of a spy memory row holding the beats of an event, one row per cycle from T0
  function automatic bit [31:0] spy_word(brm_event ev, int row, int word);
    bit [31:0] w;
    w = '0;
    if (row < ev.start_off) return w;
    for (int k = 0; k < NLinks; k++) begin
      foreach (ev.beats[k][i]) begin
        if (ev.beats[k][i].t != row || row >= SpyWindow) continue;
        if (word == 2 * k) w = ev.beats[k][i].data[31:0];
        if (word == 2 * k + 1) w = ev.beats[k][i].data[63:32];
        if (word == SpyValidWord) w[k] = 1'b1;
        if (word == SpyLastWord) w[k] = ev.beats[k][i].last;
      end
    end
    return w;
  endfunction

  // What the receivers see when a stored event replaces a live one: the stored
  // beats, checked against the recorded id, at the live event's start offset
  function automatic brm_event spy_played(brm_event stored, bit [31:0] recorded_id, brm_event live);
    brm_event ev;
    ev = new(live.seq, recorded_id, live.slot, live.t0, live.start_off);
    ev.kind = $sformatf("played (recorded id %08h) in place of %s", recorded_id, live.kind);
    ev.taus = stored.taus;
    for (int k = 0; k < NLinks; k++)
    foreach (stored.beats[k][i]) if (stored.beats[k][i].t < SpyWindow) ev.beats[k].push_back(stored.beats[k][i]);
    return ev;
  endfunction

  function automatic bit [47:0] tuser_of(bit [31:0] id, bit [15:0] flags);
    bit [47:0] t;
    t = '0;
    t[`BRM_TUSER_ID] = id;
    t[`BRM_TUSER_FLAGS] = flags;
    return t;
  endfunction

  // Counter increments of one instance or of the chip. Each carries the first
  // cycle in which its register holds it and the cycle that a reset judges it
  // by: the start of its event at the instance, or for a chip counter the
  // cycle of what it counts (a header, a discarded word or an output beat).
  class brm_count_log;
    longint at[int][$];
    longint since[int][$];
    longint amount[int][$];

    // A reset loses every increment judged by a cycle from lost_from to
    // lost_to - 1, and one judged by an earlier cycle reads zero from zero_from
    longint lost_from[$];
    longint lost_to[$];
    longint zero_from[$];
    int reset_source[$];

    // CNT_CLEAR: every increment that lands in this cycle or earlier reads zero from it
    longint clear_at[$];

    function void clear(longint cycle);
      clear_at.push_back(cycle);
    endfunction

    function bit cleared(longint landing, longint cycle);
      foreach (clear_at[i]) if (landing <= clear_at[i] && clear_at[i] <= cycle) return 1;
      return 0;
    endfunction

    function void add(int counter, longint cycle, longint from, longint n);
      if (n == 0) return;
      at[counter].push_back(cycle);
      since[counter].push_back(from);
      amount[counter].push_back(n);
    endfunction

    function void reset_begin(int source, longint lost, longint zero);
      lost_from.push_back(lost);
      lost_to.push_back(-1);
      zero_from.push_back(zero);
      reset_source.push_back(source);
    endfunction

    function void reset_end(int source, longint cycle);
      foreach (lost_to[i]) if (reset_source[i] == source && lost_to[i] < 0) lost_to[i] = cycle;
    endfunction

    function bit kept(longint from, longint cycle);
      foreach (lost_from[i]) begin
        if (from >= lost_from[i] && (lost_to[i] < 0 || from < lost_to[i])) return 0;
        if (from < lost_from[i] && zero_from[i] <= cycle) return 0;
      end
      return 1;
    endfunction

    // Whether an increment still strobes its register, which is what sets an
    // IRQ_STATUS bit. A reset that removes it in exactly the first cycle in
    // which the counter reads zero lets the strobe through, and one that
    // removes it later does not.
    function bit strobes(longint from, longint cycle);
      foreach (lost_from[i]) begin
        if (cycle == zero_from[i]) continue;
        if (from >= lost_from[i] && (lost_to[i] < 0 || from < lost_to[i])) return 0;
        if (from < lost_from[i] && zero_from[i] <= cycle) return 0;
      end
      return 1;
    endfunction

    // Value that the register holds in a cycle, saturated
    function longint value(int counter, longint cycle);
      longint v;
      v = 0;
      if (!at.exists(counter)) return 0;
      foreach (at[counter][i])
      if (at[counter][i] <= cycle && kept(since[counter][i], cycle) && !cleared(at[counter][i], cycle))
        v += amount[counter][i];
      return (v > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : v;
    endfunction
  endclass

  // APB4 master, stepped once per cycle by the testbench
  class brm_apb_driver;
    localparam int Idle = 0;
    localparam int Setup = 1;
    localparam int Access = 2;

    bit psel;
    bit penable;
    bit pwrite;
    bit [15:0] paddr;
    bit [31:0] pwdata;
    bit [3:0] pstrb;

    int phase;
    bit done;
    bit [31:0] rdata;
    bit slverr;
    int waits;
    int max_waits;
    longint setup_cycle;
    longint end_cycle;
    int transfers;

    function new();
      phase = Idle;
      max_waits = 0;
    endfunction

    function bit busy();
      return phase != Idle;
    endfunction

    function void start(bit write, bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      if (phase != Idle) $fatal(1, "APB driver: start of %04h while a transfer is open", addr);
      pwrite = write;
      paddr  = addr;
      pwdata = write ? data : 32'($urandom);
      pstrb  = write ? strb : 4'h0;
      phase  = Setup;
      done   = 0;
      waits  = 0;
    endfunction

    // Pin values for this cycle. Idle cycles carry random address and data.
    function void drive(longint cycle);
      psel = (phase != Idle);
      penable = (phase == Access);
      if (phase == Setup) setup_cycle = cycle;
      if (phase == Idle) begin
        paddr  = 16'($urandom);
        pwdata = 32'($urandom);
        pwrite = 1'($urandom);
        pstrb  = 4'($urandom);
      end
    endfunction

    function void sample(longint cycle, bit pready, bit [31:0] prdata, bit pslverr);
      case (phase)
        Setup: phase = Access;
        Access: begin
          if (pready) begin
            done = 1;
            rdata = prdata;
            slverr = pslverr;
            end_cycle = cycle;
            phase = Idle;
            transfers++;
            if (waits > max_waits) max_waits = waits;
          end else begin
            waits++;
          end
        end
        default: ;
      endcase
    endfunction
  endclass

  // Share of chip events with one or two hadronic taus among their jets
  localparam int TauEventPercent = 40;

  // Six input lanes, each slot on its own 60-cycle grid. Slot s comes on
  // lane s at phase 10 s unless a directed schedule moves it, and a lane
  // keeps its own link timing whatever slot it carries.
  class brm_lane_driver;
    brm_generator gen[NLanes];
    brm_link_driver link[NLanes];
    longint next_grid[NLanes];
    longint grid_base[NLanes];
    int events_left;
    int generated[NLanes];
    string inject[NLanes][int];
    int tm_stray;

    // Directed schedule: phase and lane of each slot, and per grid index a
    // lane of its own or none (-1)
    int slot_phase[NLanes];
    int slot_lane[NLanes];
    int route[NLanes][int];
    int lane_off[NLanes][NObjLinks];
    int vertex_at[NLanes];
    bit keep_sent;
    brm_event sent[NLanes][$];

    bit [LaneLinks*64-1:0] tdata;
    bit [LaneLinks-1:0] tvalid;
    bit [LaneLinks-1:0] tlast;
    brm_event started[NLanes];

    function new(int pileup, bit full);
      for (int s = 0; s < NLanes; s++) begin
        gen[s] = new(pileup, full, 0);
        gen[s].set_slot(3'(s), 32'h0010_0000 + 32'(s));
        gen[s].tau_percent = TauEventPercent;
        link[s] = new();
        slot_phase[s] = SlotSpacing * s;
        slot_lane[s] = s;
        lane_off[s] = gen[s].hdr_off;
        vertex_at[s] = -1;
      end
    endfunction

    function void start(longint first_grid, int count);
      for (int s = 0; s < NLanes; s++) begin
        next_grid[s] = first_grid + slot_phase[s];
        grid_base[s] = next_grid[s];
      end
      events_left = count;
    endfunction

    // One word outside every event, kept in time order on its link
    function void add_word(int lane, int k, longint at, bit [63:0] data, bit last);
      brm_link_driver::abs_beat_t a;
      int i;
      a.cycle = at;
      a.data = data;
      a.last = last;
      i = 0;
      while (i < link[lane].queue[k].size() && link[lane].queue[k][i].cycle <= at) i++;
      link[lane].queue[k].insert(i, a);
    endfunction

    function bit idle();
      if (events_left != 0) return 0;
      for (int s = 0; s < NLanes; s++) if (!link[s].idle()) return 0;
      return 1;
    endfunction

    // Offset of the cycle from the lane's grid, 0 to 59
    function int phase(int lane, longint cycle);
      return int'((cycle - grid_base[lane]) % EventPeriod + EventPeriod) % EventPeriod;
    endfunction

    function int first_link(int lane);
      for (int k = 0; k < NObjLinks; k++) if (lane_off[lane][k] == 0) return k;
      return -1;
    endfunction

    local function void refresh_crc(brm_event ev, int k);
      bit [31:0] crc;
      int n;
      n   = ev.beats[k].size();
      crc = `BRM_CRC32_INIT;
      for (int i = 0; i < n - 1; i++) crc = crc32_word(crc, ev.beats[k][i].data);
      ev.beats[k][n-1].data[`BRM_TRL_CRC] = crc;
    endfunction

    // Error kinds applied to one packed event
    function void apply(brm_event ev, int lane, string what);
      int k;
      int i;
      int bit_index;
      beat_t b;
      case (what)
        "crc": begin
          k = $urandom_range(NObjLinks - 1, 0);
          i = $urandom_range(ev.beats[k].size() - 2, 1);
          bit_index = $urandom_range(46, 0);
          ev.beats[k][i].data[bit_index] ^= 1'b1;
          ev.kind = $sformatf("crc link %0d word %0d", k, i);
        end
        "hdr_id": begin
          k = first_link(lane);
          bit_index = $urandom_range(31, 0);
          ev.beats[k][0].data[bit_index] ^= 1'b1;
          refresh_crc(ev, k);
          ev.kind = $sformatf("id in earliest header, link %0d", k);
        end
        "tm_stray": begin
          // Header naming the slot opposite ours, far outside its header window
          b.t = StrayAt;
          b.data = header_word(ev.id + 3, 3'((lane + NLanes / 2) % NLanes));
          b.last = 0;
          ev.beats[0].push_back(b);
          b.t++;
          b.data = trailer_word(crc32_word(`BRM_CRC32_INIT, b.data));
          b.last = 1;
          ev.beats[0].push_back(b);
          ev.kind = "stray header after the window";
          tm_stray++;
        end

        // Packets of the lane's earliest link
        "no_trailer": begin
          k = first_link(lane);
          void'(ev.beats[k].pop_back());
          ev.kind = $sformatf("no trailer on link %0d", k);
        end
        "after_trailer": begin
          k = first_link(lane);
          if (ev.beats[k][ev.beats[k].size()-1].t >= EvtLast)
            gen[ev.slot].repack_words(ev, k, 0, ev.beats[k][0].t);
          b.t = ev.beats[k][ev.beats[k].size()-1].t + 1;
          b.data = {8'h00, 24'($urandom), 32'($urandom)};
          b.last = 0;
          ev.beats[k].push_back(b);
          ev.kind = $sformatf("beat after the trailer on link %0d at T0+%0d", k, b.t);
        end
        "no_packet": begin
          k = first_link(lane);
          ev.beats[k].delete();
          ev.kind = $sformatf("no packet on link %0d", k);
        end
        "marker_a4": begin
          k = first_link(lane);
          ev.beats[k][0].data[`BRM_HDR_MARK] = 8'hA4;
          ev.kind = $sformatf("marker A4 in the header of link %0d", k);
        end
        default: $fatal(1, "unknown injection %s", what);
      endcase
    endfunction

    function void drive(longint cycle);
      brm_event ev;
      int index;
      int lane;
      for (int s = 0; s < NLanes; s++) begin
        if (events_left > 0 && cycle + SlotSpacing >= next_grid[s]) begin
          index = int'((next_grid[s] - grid_base[s]) / EventPeriod);
          lane = route[s].exists(index) ? route[s][index] : slot_lane[s];
          if (lane >= 0) begin
            gen[s].hdr_off = lane_off[lane];
            ev = gen[s].physics(next_grid[s]);
            if (vertex_at[lane] >= 0) ev.beats[VtxLink][0].t = vertex_at[lane];
            if (inject[s].exists(index)) apply(ev, lane, inject[s][index]);
            link[lane].add(ev);
            if (keep_sent) sent[lane].push_back(ev);
            generated[s]++;
          end else begin
            gen[s].next_id += `BRM_N_SLOTS;
          end
          next_grid[s] += EventPeriod;
          events_left--;
        end
        link[s].drive(cycle);
        started[s] = link[s].started;
        for (int k = 0; k < NObjLinks; k++) begin
          tdata[(NLinks*s+k)*64+:64] = link[s].obj_tdata[64*k+:64];
          tvalid[NLinks*s+k] = link[s].obj_tvalid[k];
          tlast[NLinks*s+k] = link[s].obj_tlast[k];
        end
        tdata[(NLinks*s+VtxLink)*64+:64] = link[s].vtx_tdata;
        tvalid[NLinks*s+VtxLink] = link[s].vtx_tvalid;
        tlast[NLinks*s+VtxLink] = link[s].vtx_tlast;
      end
    endfunction
  endclass

  // Event start of a slot as the distributor issues it. Only a start from an
  // early lock carries an advance.
  typedef struct {
    int slot;
    int lane;
    longint grid;
    int offset;
    int advance;
    bit [31:0] id;
  } tm_claim_t;

  // Distributor rules at the input ports: headers and packets, lane frames,
  // slot lock, window, relock and unlock. It is stepped with the stimulus of
  // every cycle and logs its TM_ERRORS and DISCARDED counts.
  class brm_tm_model;
    localparam int NSlots = `BRM_N_SLOTS;
    localparam int RelockLead = `BRM_HDR_WINDOW - 1;
    localparam int UnlockMisses = 3;
    localparam longint Never = -1000;

    // Verdicts on the headers that name a slot on a lane carrying no event
    localparam int Refuse = 0;
    localparam int Lock = 1;
    localparam int Claim = 2;
    localparam int LateLock = 3;
    localparam int EarlyLock = 4;

    bit in_packet[NLanes][NObjLinks];
    longint frame_last[NLanes];
    longint carry_last[NLanes];
    int carry_slot[NLanes];
    longint tm_counted[NLanes];
    longint tm_landing;

    bit locked[NSlots];
    longint grid[NSlots];
    bit claimed[NSlots];
    bit [31:0] expected_id[NSlots];
    longint quiet_from[NSlots];
    longint last_start[NSlots];
    bit off_grid[NSlots];
    int misses[NSlots];

    // Object links that sent the slot a header since its last lock, and
    // whether that lock saw a single link with no claim since
    bit [NObjLinks-1:0] record[NSlots];
    bit fresh[NSlots];

    tm_claim_t claims[$];
    tm_claim_t history[$];
    int tm_errors;
    int discarded;
    int early_locks;
    int late_locks;
    int unlocks;

    function new();
      reset(0);
    endfunction

    function void reset(longint first);
      for (int l = 0; l < NLanes; l++) begin
        for (int k = 0; k < NObjLinks; k++) in_packet[l][k] = 0;
        frame_last[l] = Never;
        carry_last[l] = Never;
        carry_slot[l] = -1;
        tm_counted[l] = Never;
      end
      for (int s = 0; s < NSlots; s++) begin
        locked[s] = 0;
        claimed[s] = 0;
        quiet_from[s] = first;
        last_start[s] = Never;
        off_grid[s] = 0;
        misses[s] = 0;
        record[s] = '0;
        fresh[s] = 0;
      end
      tm_landing = 0;
    endfunction

    local function void tm_error(int lane, longint cycle, brm_count_log counts);
      longint landing;
      if (cycle - tm_counted[lane] <= RelockLead) return;
      tm_counted[lane] = cycle;
      landing = cycle + CountTmErrorsAt;
      if (landing <= tm_landing) landing = tm_landing + 1;
      tm_landing = landing;
      counts.add(RegTmErrors, landing, cycle, 1);
      tm_errors++;
    endfunction

    local function void start(int s, int lane, longint cycle, int advance);
      tm_claim_t c;
      c.slot = s;
      c.lane = lane;
      c.grid = grid[s];
      c.offset = int'(cycle - grid[s]);
      c.id = expected_id[s];
      c.advance = advance;
      claimed[s] = 1;
      last_start[s] = cycle;
      carry_last[lane] = grid[s] + EvtLast;
      carry_slot[lane] = s;
      claims.push_back(c);
      history.push_back(c);
    endfunction

    // Links whose headers reach the slot's event
    local function void note(int s, bit [NObjLinks-1:0] links);
      record[s] |= links;
      if ($countones(record[s]) > 1) fresh[s] = 0;
    endfunction

    // Every lock starts its event with offset 0 and its record afresh
    local function void lock(int s, int lane, longint cycle, bit [31:0] id, int advance,
                             bit [NObjLinks-1:0] links);
      locked[s] = 1;
      grid[s] = cycle;
      expected_id[s] = id;
      misses[s] = 0;
      start(s, lane, cycle, advance);
      record[s] = links;
      fresh[s] = ($countones(links) == 1);
    endfunction

    local function void claim(int s, int lane, longint cycle, bit [NObjLinks-1:0] links);
      start(s, lane, cycle, 0);
      fresh[s] = 0;
      note(s, links);
    endfunction

    // The headers of one lane and cycle that name a slot are judged together,
    // with the id of the lowest link
    local function int judge(int s, longint cycle, bit [31:0] id, bit [NObjLinks-1:0] links);
      if (!locked[s])
        return (cycle - quiet_from[s] >= LockQuiet && cycle - last_start[s] >= EventPeriod) ? Lock : Refuse;
      if (!claimed[s] && cycle >= grid[s] && cycle <= grid[s] + HdrLast)
        return (fresh[s] && cycle > grid[s]) ? LateLock : Claim;
      if (cycle >= grid[s] - RelockLead && cycle < grid[s] && id == expected_id[s] && (links & ~record[s]) != 0)
        return EarlyLock;
      return Refuse;
    endfunction

    local function void take(int s, int lane, longint cycle, bit [31:0] id, bit [NObjLinks-1:0] links,
                             int verdict);
      case (verdict)
        Lock: lock(s, lane, cycle, id, 0, links);
        LateLock: begin
          lock(s, lane, cycle, id, 0, links);
          late_locks++;
        end
        EarlyLock: begin
          lock(s, lane, cycle, id, int'(grid[s] - cycle), links);
          early_locks++;
        end
        default: claim(s, lane, cycle, links);
      endcase
    endfunction

    function void step(longint cycle, bit rst_low, bit [LaneLinks*64-1:0] tdata, bit [LaneLinks-1:0] tvalid,
                       bit [LaneLinks-1:0] tlast, brm_count_log counts);
      bit [63:0] d;
      int s;
      int words;
      int taken;
      int verdict;
      bit [NObjLinks-1:0] headers;
      bit [NObjLinks-1:0] naming[NSlots];
      bit [31:0] first_id[NSlots];
      bit seen[NLanes];
      int named[$];
      claims.delete();
      if (rst_low) begin
        reset(cycle + 1);
        return;
      end

      // Windows that closed in the cycle before
      for (s = 0; s < NSlots; s++) begin
        if (!locked[s] || cycle <= grid[s] + HdrLast) continue;
        if (claimed[s] || !off_grid[s]) misses[s] = 0;
        else misses[s]++;
        off_grid[s] = 0;
        claimed[s] = 0;
        grid[s] += EventPeriod;
        expected_id[s] += NSlots;
        if (misses[s] == UnlockMisses) begin
          locked[s] = 0;
          misses[s] = 0;
          quiet_from[s] = cycle;
          unlocks++;
        end
      end

      // Headers, lane by lane, the lower lane first
      for (int l = 0; l < NLanes; l++) begin
        seen[l] = 0;
        headers = '0;
        for (s = 0; s < NSlots; s++) naming[s] = '0;
        for (int k = 0; k < NObjLinks; k++) begin
          if (!tvalid[NLinks*l+k]) continue;
          d = tdata[(NLinks*l+k)*64+:64];
          if (in_packet[l][k]) begin
            if (tlast[NLinks*l+k]) in_packet[l][k] = 0;
            continue;
          end
          if (d[`BRM_HDR_MARK] != `BRM_HDR_MARKER) continue;
          headers[k] = 1;
          s = int'(d[`BRM_HDR_SLOT]);
          named.push_back(s);
          if (s >= NSlots) continue;
          if (naming[s] == 0) first_id[s] = d[`BRM_HDR_ID];
          naming[s][k] = 1;
        end
        if (headers == 0) continue;

        // A lane that carries an event passes every header to its instance
        if (cycle <= carry_last[l]) begin
          note(carry_slot[l], naming[carry_slot[l]]);

        // Otherwise the lowest slot that takes its headers gets the lane, and
        // the headers of a lane that takes none are time-multiplex errors
        end else begin
          taken = -1;
          for (s = 0; s < NSlots && taken < 0; s++) begin
            if (naming[s] == 0) continue;
            verdict = judge(s, cycle, first_id[s], naming[s]);
            if (verdict == Refuse) continue;
            take(s, l, cycle, first_id[s], naming[s], verdict);
            taken = s;
          end
          if (taken < 0) begin
            for (s = 0; s < NSlots; s++)
            if (naming[s] != 0 && locked[s] && (cycle < grid[s] || cycle > grid[s] + HdrLast)) off_grid[s] = 1;
            tm_error(l, cycle, counts);
            continue;
          end
        end

        for (int k = 0; k < NObjLinks; k++) if (headers[k]) in_packet[l][k] = !tlast[NLinks*l+k];
        seen[l] = 1;
        if (cycle > frame_last[l]) frame_last[l] = cycle + EvtLast;
      end
      foreach (named[i]) if (named[i] < NSlots) quiet_from[named[i]] = cycle;

      // Words of lanes that carry no event
      for (int l = 0; l < NLanes; l++) begin
        if (cycle <= carry_last[l]) continue;
        words = 0;
        for (int k = 0; k < NLinks; k++) words += tvalid[NLinks*l+k];
        if (words == 0) continue;
        counts.add(RegDiscarded, cycle + CountDiscardedAt, cycle, words);
        discarded += words;
      end

      // A frame ends every packet of its lane in its last cycle
      for (int l = 0; l < NLanes; l++)
      if (cycle == frame_last[l]) for (int k = 0; k < NObjLinks; k++) in_packet[l][k] = 0;
    endfunction
  endclass

  typedef longint cycle_queue_t[$];

  // IRQ_STATUS bits
  localparam int IrqWidth = 12;
  localparam bit [31:0] IrqBits = 32'h0000_0F3F;
  localparam int IrqTmError = 8;
  localparam int IrqOrderError = 9;
  localparam int IrqSubstituted = 10;
  localparam int IrqCommitDone = 11;

  // IRQ_STATUS, IRQ_MASK and the irq pin. The bit sets come from the counter
  // logs once the drain has shown every event, so reads and the pin are
  // judged at the end of the test.
  class brm_irq_model;
    longint sets[IrqWidth][$];
    longint commit_done[$];

    // Clears from a cycle on, for the W1C writes and s_apb_presetn
    longint clear_from[$];
    bit [31:0] clear_bits[$];

    // s_apb_presetn low from low_from to high_from - 1
    longint low_from[$];
    longint high_from[$];

    longint mask_from[$];
    bit [31:0] mask_value[$];

    // What the bench saw: reads by their access phase, W1C writes, pin changes
    longint read_access[$];
    bit [31:0] read_value[$];
    longint write_access[$];
    bit [31:0] write_bits[$];
    longint pin_from[$];
    bit pin_value[$];

    // Both resets start low in cycle 0
    function new();
      presetn_fall(0);
    endfunction

    function void presetn_fall(longint cycle);
      low_from.push_back(cycle);
      high_from.push_back(-1);
      clear_from.push_back(cycle + 1);
      clear_bits.push_back('1);
      mask_from.push_back(cycle + 1);
      mask_value.push_back('0);
    endfunction

    function void presetn_rise(longint cycle);
      high_from[high_from.size()-1] = cycle;
    endfunction

    function void clear(longint access, bit [31:0] bits);
      clear_from.push_back(access + 1);
      clear_bits.push_back(bits);
      write_access.push_back(access);
      write_bits.push_back(bits);
    endfunction

    function void mask_write(longint access, bit [31:0] value, bit [3:0] strb);
      bit [31:0] merged;
      merged = mask(access + 1);
      for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = value[8*b+:8];
      mask_from.push_back(access + 1);
      mask_value.push_back(merged);
    endfunction

    function void read(longint access, bit [31:0] value);
      read_access.push_back(access);
      read_value.push_back(value);
    endfunction

    function void pin(longint cycle, bit value);
      if (pin_value.size() != 0 && pin_value[pin_value.size()-1] == value) return;
      pin_from.push_back(cycle);
      pin_value.push_back(value);
    endfunction

    // A set in cycles X + 1 to Y of a reset low in X to Y - 1 is lost
    function bit lost(longint cycle);
      foreach (low_from[i])
      if (cycle > low_from[i] && (high_from[i] < 0 || cycle <= high_from[i])) return 1;
      return 0;
    endfunction

    // A bit holds 1 when its latest set so far came before every clear since
    function bit status(int b, longint cycle);
      longint latest;
      latest = -1;
      foreach (sets[b][i])
      if (sets[b][i] <= cycle && sets[b][i] > latest && !lost(sets[b][i])) latest = sets[b][i];
      if (latest < 0) return 0;
      foreach (clear_from[i])
      if (clear_bits[i][b] && clear_from[i] > latest && clear_from[i] <= cycle) return 0;
      return 1;
    endfunction

    function bit [31:0] status_word(longint cycle);
      bit [31:0] w;
      w = '0;
      for (int b = 0; b < IrqWidth; b++) if (IrqBits[b]) w[b] = status(b, cycle);
      return w;
    endfunction

    function bit [31:0] mask(longint cycle);
      bit [31:0] m;
      m = '0;
      foreach (mask_from[i]) if (mask_from[i] <= cycle) m = mask_value[i];
      return m;
    endfunction

    function bit pin_seen(longint cycle);
      bit v;
      v = 0;
      foreach (pin_from[i]) if (pin_from[i] <= cycle) v = pin_value[i];
      return v;
    endfunction

    // Every read against the model, then the pin in every cycle from first on.
    // Both sides are constant between the cycles in which a set, a clear, a
    // mask write or a pin change takes effect, so only those are evaluated.
    function void check(longint first, longint last, ref string errors[$]);
      longint points[$];
      bit [31:0] expected;
      bit pin_expected;
      foreach (read_access[i]) begin
        expected = status_word(read_access[i]);
        if ((read_value[i] & IrqBits) != expected)
          errors.push_back($sformatf("IRQ_STATUS read with its access phase at cycle %0d: expected %03h, observed %03h",
                                     read_access[i], expected, read_value[i] & IrqBits));
      end

      points.push_back(first);
      for (int b = 0; b < IrqWidth; b++) foreach (sets[b][i]) points.push_back(sets[b][i]);
      foreach (clear_from[i]) points.push_back(clear_from[i]);
      foreach (mask_from[i]) points.push_back(mask_from[i]);
      foreach (pin_from[i]) points.push_back(pin_from[i]);
      points.sort();
      foreach (points[i]) begin
        if (points[i] < first || points[i] > last || (i > 0 && points[i] == points[i-1])) continue;
        pin_expected = ((status_word(points[i]) & mask(points[i])) != 0);
        if (pin_seen(points[i]) != pin_expected)
          errors.push_back($sformatf("irq %0d from cycle %0d, expected %0d with IRQ_STATUS %03h and IRQ_MASK %03h",
                                     pin_seen(points[i]), points[i], pin_expected,
                                     status_word(points[i]), mask(points[i]) & IrqBits));
      end
    endfunction
  endclass

  // JET_CONE and JET_SEED as one word, as the instance exports a bank
  typedef struct packed {
    bit [15:0] cone;
    bit [19:0] seed;
  } jet_cfg_t;

  function automatic jet_cfg_t jet_defaults();
    jet_cfg_t c;
    c.seed = `BRM_DEF_JET_SEED;
    c.cone = `BRM_DEF_JET_CONE;
    return c;
  endfunction

  // Tau fields of a configuration bank, in the order the instance exports them
  typedef struct packed {
    bit [7:0]  iso_rel;
    bit [7:0]  strip_phi;
    bit [7:0]  strip_eta;
    bit [15:0] iso;
    bit [15:0] signal;
    bit [19:0] seed;
  } tau_cfg_t;

  function automatic tau_cfg_t tau_defaults();
    tau_cfg_t c;
    c.seed = `BRM_TAU_SEED_DEFAULT;
    c.signal = `BRM_TAU_SIGNAL_DEFAULT;
    c.iso = `BRM_TAU_ISO_DEFAULT;
    c.strip_eta = `BRM_TAU_STRIP_ETA_DEFAULT;
    c.strip_phi = `BRM_TAU_STRIP_PHI_DEFAULT;
    c.iso_rel = `BRM_TAU_ISO_REL_DEFAULT;
    return c;
  endfunction

  function automatic string tau_cfg_text(tau_cfg_t c);
    return $sformatf("TAU_SEED %0d TAU_SIGNAL %0d TAU_ISO %0d TAU_STRIP_ETA %0d TAU_STRIP_PHI %0d TAU_ISO_REL %0d",
                     c.seed, c.signal, c.iso, c.strip_eta, c.strip_phi, c.iso_rel);
  endfunction

  function automatic bit is_tau_reg(bit [15:0] addr);
    return addr == RegTauSeed || addr == RegTauCone || addr == RegTauStrip || addr == RegTauIsoRel;
  endfunction

  // One event expected on an output lane
  class brm_chip_expect;
    brm_event ev;
    int lane;
    longint grid;
    bit must_subst;
    bit optional;
    bit must_clean;
    bit counts_late;
    longint cut_cycle;
    int cut_beat;
    longint stream_cut_cycle;
    bit [NStreams-1:0] stream_cut_mask;
    int stream_cut_beat;
    bit delivered;
    bit dropped;
    bit not_taken;
    bit [15:0] flags_seen;
    brm_event played;

    // Grid point of the start, which the instance keeps, and at the inputs.
    // The collector may move the event's due cycle earlier. An event that
    // gave way to an early lock loads no region and starts no output, so it
    // never counts in FLAGGED.
    longint first_grid;
    longint input_grid;
    bit moved;
    bit gave_way;

    function new(brm_event ev, int lane, longint grid);
      this.ev = ev;
      this.lane = lane;
      this.grid = grid;
      first_grid = grid;
      input_grid = grid;
      cut_cycle = -1;
      cut_beat = -1;
      stream_cut_cycle = -1;
      stream_cut_beat = -1;
    endfunction

    function longint due();
      return grid + FirstBeat;
    endfunction
  endclass

  // Chip scoreboard: per-lane order, ids, latency, words and configuration epochs
  class brm_chip_scoreboard;
    brm_model model;
    brm_chip_expect queue[NLanes][$];
    brm_chip_expect current[NLanes];
    brm_result expected[NLanes];
    bit [47:0] expected_tuser[NLanes];
    bit [47:0] tuser_mask[NLanes];
    int beat[NLanes];
    bit [63:0] observed[NLanes][NStreams][OutBeats];

    // Configuration epochs, index = commits acknowledged
    brm_cfg shadow;
    brm_cfg epoch_cfg[$];
    jet_cfg_t jet_shadow;
    jet_cfg_t jet_epoch[$];
    tau_cfg_t tau_shadow;
    tau_cfg_t tau_epoch[$];
    brm_epoch_tracker epochs[NLanes];
    int acks;
    bit commit_pending;
    bit commit_written;
    int parity0;
    int last_epoch[NLanes];
    int last_position[NLanes];
    bit soft_active[NLanes];
    bit rst_active;

    // Events that must leave clean, per lane
    longint clean_from[NLanes];
    int clean_left[NLanes];
    int clean_seen[NLanes];

    // Spy: the next event after an arm cycle is captured or replaced
    bit capture_armed[NLanes];
    longint spy_arm_cycle[NLanes];
    brm_event captured[NLanes];
    brm_event play_source[NLanes];
    bit [31:0] play_id[NLanes];
    int play_left[NLanes];
    bit play_ending[NLanes];
    int events_played;

    // Results
    int events_out;
    int events_flagged;
    int events_subst;
    int events_dropped;
    int events_moved;
    int events_trunc;
    int events_cut;
    int lane_out[NLanes];
    int parity_seen[2];
    longint latency_min;
    longint latency_max;
    int tvalid_in_reset;

    int lane_flagged[NLanes];
    longint now;

    // Beat 0 of the last event that left on each lane, and the newest event
    // that each instance took
    longint last_first_beat[NLanes];
    brm_chip_expect newest[NLanes];

    // Grid points of the events that left, and the first low cycle of every rst_n
    longint out_grid[$];
    longint rst_falls[$];

    // Counter increments per instance and of the chip
    brm_count_log counts[NLanes];
    brm_count_log chip_counts;
    longint subst_landing;
    longint order_landing;

    // SOFT_RESET writes that set a bit, those with their access phase in the
    // four cycles before beat 47 of an event that still leaves whole, and
    // those of them whose event had TRUNC or FLAGGED counts
    int soft_sets;
    int soft_sets_late;
    int soft_sets_late_counted;
    brm_chip_expect last_whole[NLanes];

    // Interrupts, and the SOFT_RESET writes that set a bit by lane and access phase
    brm_irq_model irq;
    int soft_set_lane[$];
    longint soft_set_access[$];

    function new();
      model = new();
      shadow = new();
      epoch_cfg.push_back(shadow.copy());
      jet_shadow = jet_defaults();
      jet_epoch.push_back(jet_shadow);
      tau_shadow = tau_defaults();
      tau_epoch.push_back(tau_shadow);
      parity0 = 0;
      latency_min = 1 << 30;
      latency_max = -1;
      chip_counts = new();
      irq = new();
      for (int s = 0; s < NLanes; s++) begin
        counts[s] = new();
        epochs[s] = new();
        last_first_beat[s] = -EventPeriod;
      end
    endfunction

    function void fail(int lane, string what);
      brm_chip_expect x;
      $display("MISMATCH on output lane %0d: %s", lane, what);
      x = current[lane];
      if (x == null && queue[lane].size() != 0) x = queue[lane][0];
      if (x != null) begin
        $display("  expected event: id %08h grid point %0d, beat 0 due at %0d, last beat at %0d%s%s%s",
                 x.ev.start_id, x.grid, x.due(), x.grid + Latency,
                 x.must_subst ? ", substituted" : "",
                 (x.cut_cycle >= 0) ? $sformatf(", cut at cycle %0d", x.cut_cycle) : "",
                 x.optional ? ", optional" : "");
        x.ev.print();
        if (x.played != null) x.played.print();
        if (current[lane] != null)
          $display("  expected TUSER %012h (mask %012h), flags %s, epoch %0d: %s",
                   expected_tuser[lane], tuser_mask[lane],
                   (expected[lane] != null) ? flag_text(expected[lane].flags) : "substituted",
                   last_epoch[lane], epoch_cfg[last_epoch[lane]].text());
      end
      $fatal(1, "chip scoreboard mismatch");
    endfunction

    // Stimulus hooks
    function brm_chip_expect add(int lane, brm_event ev, longint cycle, int advance = 0);
      brm_chip_expect x;
      bit taken;
      x = new(ev, lane, cycle);
      ev.start_cycle = cycle;
      compact(lane, cycle);
      taken = accept(lane, cycle, advance);
      x.must_subst = soft_active[lane] || !taken;
      x.not_taken = !taken;
      if (!soft_active[lane] && taken) newest[lane] = x;
      spy_mark(lane, x, cycle);
      queue[lane].push_back(x);
      if (clean_left[lane] > 0 && cycle >= clean_from[lane]) begin
        x.must_clean = 1;
        clean_left[lane]--;
      end
      return x;
    endfunction

    // Schedule push: a queued event of rank r (1 the newest) due under 60 r
    // cycles before the new one moves to exactly 60 r before it. Its instance
    // keeps the old T0, so the moved event is substituted. The collector
    // counts no order error for a moved event, neither at its beat 0 nor for
    // the instance beats that follow it.
    local function void compact(int lane, longint grid);
      int r;
      r = 1;
      for (int i = queue[lane].size() - 1; i >= 0; i--) begin
        if (queue[lane][i].grid > grid - EventPeriod * r) begin
          queue[lane][i].grid = grid - EventPeriod * r;
          queue[lane][i].moved = 1;
          queue[lane][i].must_subst = 1;
          events_moved++;
        end
        r++;
      end
    endfunction

    // Sequencer acceptance of a start with an advance. A start accepted only
    // thanks to its advance makes the newest event give way.
    local function bit accept(int lane, longint grid, int advance);
      longint age;
      if (newest[lane] == null) return 1;
      age = grid - newest[lane].first_grid;
      if (age >= EventPeriod) return 1;
      if (age + advance < EventPeriod) return 0;
      newest[lane].gave_way = 1;
      $display("lane %0d event %08h gives way to the start at grid point %0d", lane,
               newest[lane].ev.start_id, grid);
      return 1;
    endfunction

    // The next count events of the lane from this grid point must leave unflagged
    function void require_clean(int lane, longint from_grid, int count);
      clean_from[lane] = from_grid;
      clean_left[lane] = count;
      clean_seen[lane] = 0;
      foreach (queue[lane][i]) begin
        if (clean_left[lane] > 0 && queue[lane][i].grid >= from_grid) begin
          queue[lane][i].must_clean = 1;
          clean_left[lane]--;
        end
      end
    endfunction

    function void spy_mark(int lane, brm_chip_expect x, longint cycle);
      if (cycle <= spy_arm_cycle[lane]) return;
      if (capture_armed[lane]) begin
        captured[lane] = x.ev;
        capture_armed[lane] = 0;
      end
      if (play_left[lane] > 0) begin
        x.played = spy_played(play_source[lane], play_id[lane], x.ev);
        play_left[lane]--;
        play_ending[lane] = (play_left[lane] == 0);
        for (int k = 0; k < NLinks; k++)
        foreach (x.ev.beats[k][i])
        if (x.ev.beats[k][i].t >= x.ev.start_off && x.ev.beats[k][i].t < SpyWindow)
          counts[lane].add(InstSpyDiscarded, x.ev.t0 + x.ev.beats[k][i].t + CountSpyDiscardedAt,
                           cycle + DistStages, 1);
        return;
      end

      // The live event after the last played one leaves unflagged
      if (play_ending[lane]) begin
        x.must_clean = 1;
        play_ending[lane] = 0;
      end
    endfunction

    // A reset of the instance returns the spy to idle
    function void spy_reset(int lane);
      capture_armed[lane] = 0;
      play_left[lane] = 0;
      play_ending[lane] = 0;
    endfunction

    function void arm_capture(int lane, longint cycle);
      capture_armed[lane] = 1;
      captured[lane] = null;
      spy_arm_cycle[lane] = cycle;
    endfunction

    function void arm_play(int lane, longint cycle, brm_event source, bit [31:0] recorded_id, int count);
      play_source[lane] = source;
      play_id[lane] = recorded_id;
      play_left[lane] = count;
      spy_arm_cycle[lane] = cycle;
    endfunction

    function void on_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      if (addr[15:12] == 4'h0 && brm_cfg::is_cfg_addr(addr[11:0])) shadow.write(addr[11:0], data, strb);
      if (addr == RegJetSeed || addr == RegJetCone) jet_write(addr, data, strb);
      if (is_tau_reg(addr)) tau_write(addr, data, strb);
    endfunction

    local function void jet_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] value;
      value = jet_read(addr);
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      if (addr == RegJetSeed) jet_shadow.seed = value[19:0];
      else jet_shadow.cone = value[15:0];
    endfunction

    function bit [31:0] jet_read(bit [15:0] addr);
      return (addr == RegJetSeed) ? 32'(jet_shadow.seed) : 32'(jet_shadow.cone);
    endfunction

    local function void tau_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
      bit [31:0] value;
      value = tau_read(addr);
      for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
      case (addr)
        RegTauSeed: tau_shadow.seed = value[19:0];
        RegTauCone: {tau_shadow.iso, tau_shadow.signal} = value;
        RegTauStrip: {tau_shadow.strip_phi, tau_shadow.strip_eta} = value[15:0];
        default: tau_shadow.iso_rel = value[7:0];
      endcase
    endfunction

    function bit [31:0] tau_read(bit [15:0] addr);
      case (addr)
        RegTauSeed: return 32'(tau_shadow.seed);
        RegTauCone: return {tau_shadow.iso, tau_shadow.signal};
        RegTauStrip: return {16'h0, tau_shadow.strip_phi, tau_shadow.strip_eta};
        default: return 32'(tau_shadow.iso_rel);
      endcase
    endfunction

    // CNT_CLEAR with its access phase in this cycle. The counters it names
    // read zero two cycles later.
    function void on_cnt_clear(longint access, bit [31:0] data, bit [3:0] strb);
      bit [31:0] bits;
      for (int b = 0; b < 4; b++) bits[8*b+:8] = strb[b] ? data[8*b+:8] : 8'h0;
      for (int s = 0; s < NLanes; s++) if (bits[s]) counts[s].clear(access + 2);
      if (bits[8]) chip_counts.clear(access + 2);
    endfunction

    // Configuration held by the lane's bank of one parity in a cycle, as an
    // index of epoch_cfg. A bank is written at the end of its copy cycle. The
    // bank that no copy has reached yet holds the defaults (-1).
    function int cfg_bank(int lane, bit parity, longint cycle);
      int found;
      found = -1;
      for (int n = 0; n < epochs[lane].size(); n++)
        if (((parity0 ^ n) & 1) == int'(parity) && (n == 0 || epochs[lane].copy_at(n) < cycle))
          found = epochs[lane].cfg_index[n];
      return found;
    endfunction

    function jet_cfg_t jet_cfg_of(int index);
      return (index < 0) ? jet_defaults() : jet_epoch[index];
    endfunction

    function tau_cfg_t tau_cfg_of(int index);
      return (index < 0) ? tau_defaults() : tau_epoch[index];
    endfunction

    function void on_commit_req(longint cycle);
      epoch_cfg.push_back(shadow.copy());
      jet_epoch.push_back(jet_shadow);
      tau_epoch.push_back(tau_shadow);
      commit_pending = 1;
      commit_written = 0;
    endfunction

    // End of the COMMIT write, one cycle after its access phase began. The
    // instances see the request from this cycle.
    function void on_commit_write(longint cycle);
      if (!commit_pending) on_commit_req(cycle);
      if (commit_written) return;
      for (int s = 0; s < NLanes; s++) epochs[s].request(epoch_cfg.size() - 1, cycle);
      commit_written = 1;
    endfunction

    // COMMIT first reads 0 two cycles after the last copy, and bit 11 is set then
    function void on_commit_ack();
      irq.commit_done.push_back(copy_done() + 2);
      acks++;
      commit_pending = 0;
      commit_written = 0;
    endfunction

    // Cycle in which the last instance copies the pending commit
    function longint copy_done();
      longint c;
      c = epochs[0].latest_copy();
      for (int s = 1; s < NLanes; s++) if (epochs[s].latest_copy() > c) c = epochs[s].latest_copy();
      return c;
    endfunction

    // Parity of the newest copy of an instance
    function bit active_parity(int lane);
      return 1'(parity0 ^ ((epochs[lane].size() - 1) & 1));
    endfunction

    // s_apb_presetn returns the shadow to its defaults and drops a pending
    // COMMIT where it has not been copied. SOFT_RESET clears as if a write
    // with its access phase in this cycle had cleared it.
    function void on_presetn(longint cycle);
      int dropped;
      irq.presetn_fall(cycle);
      shadow.set_defaults();
      jet_shadow = jet_defaults();
      tau_shadow = tau_defaults();
      for (int s = 0; s < NLanes; s++) if (soft_active[s]) soft_end(s, cycle + 1);
      if (commit_pending) begin
        dropped = 0;
        if (commit_written) for (int s = 0; s < NLanes; s++) dropped += epochs[s].abandon(cycle);
        if (!commit_written || dropped == NLanes) begin
          void'(epoch_cfg.pop_back());
          void'(jet_epoch.pop_back());
          void'(tau_epoch.pop_back());
        end
      end
      commit_pending = 0;
      commit_written = 0;
    endfunction

    // rst_n: every event in flight is lost. Those that had started still
    // counted until the reset, so their counts go to the log, where the
    // reset clears them.
    function void on_rst();
      rst_falls.push_back(now);
      for (int s = 0; s < NLanes; s++) begin
        foreach (queue[s][i])
        if (!queue[s][i].not_taken) count_event(s, queue[s][i], predict_counts(s, queue[s][i]));
        queue[s].delete();
        current[s] = null;
        last_first_beat[s] = -EventPeriod;
        newest[s] = null;
      end
      subst_landing = 0;
      order_landing = 0;
    endfunction

    // Datapath reset levels seen by the commit rule and the counters. Every
    // unit of an instance registers its own copy of the reset, so the
    // instances are in reset one cycle after the chip counters. A chip count
    // whose source came before the reset is lost even when it would land
    // after a short reset has ended.
    function void reset_level(bit rst_low, longint cycle);
      now = cycle;
      if (rst_low && !rst_active) begin
        chip_counts.reset_begin(SourceRst, cycle, cycle + 1);
        for (int s = 0; s < NLanes; s++) counts[s].reset_begin(SourceRst, cycle + 1, cycle + 2);
      end
      if (!rst_low && rst_active) begin
        chip_counts.reset_end(SourceRst, cycle);
        for (int s = 0; s < NLanes; s++) counts[s].reset_end(SourceRst, cycle + 1);
      end
      rst_active = rst_low;
      for (int s = 0; s < NLanes; s++)
      epochs[s].datapath_reset(rst_active || soft_active[s], cycle + 1);
    endfunction

    // Cycle after the first cycle of the access phase of a SOFT_RESET write
    // that sets the lane's bit. The instance is in reset from the next cycle,
    // its counters read zero from the one after, and output beats from three
    // cycles later on are null words.
    function void soft_begin(int lane, longint cycle);
      longint null_from;
      brm_chip_expect closest;
      null_from = cycle + 4;
      soft_active[lane] = 1;
      newest[lane] = null;
      soft_set_lane.push_back(lane);
      soft_set_access.push_back(cycle - 1);
      epochs[lane].datapath_reset(1, cycle + 1);
      counts[lane].reset_begin(SourceSoft, cycle + 1, cycle + 2);

      closest = last_whole[lane];
      if (current[lane] != null && current[lane].cut_cycle < 0 && current[lane].grid + Latency < null_from)
        closest = current[lane];
      soft_sets++;
      if (closest != null && cycle - 1 >= closest.grid + Latency - 4 && cycle - 1 < closest.grid + Latency) begin
        soft_sets_late++;
        if (closest.counts_late) soft_sets_late_counted++;
        $display("lane %0d soft reset with its access phase %0d cycles before beat 47 of event %08h",
                 lane, closest.grid + Latency - cycle + 1, closest.ev.start_id);
      end

      if (current[lane] != null && current[lane].grid + Latency >= null_from)
        current[lane].cut_cycle = null_from;
      foreach (queue[lane][i]) begin
        if (queue[lane][i].due() >= null_from) queue[lane][i].must_subst = 1;
        else if (queue[lane][i].grid + Latency >= null_from) queue[lane][i].cut_cycle = null_from;
      end
    endfunction

    // Same for the write that clears the bit. An event is taken when its start
    // reaches the instance from the cycle after next on, that is when its
    // claiming header came one cycle before the access phase or later.
    function void soft_end(int lane, longint cycle);
      soft_active[lane] = 0;
      epochs[lane].datapath_reset(rst_active, cycle + 1);
      counts[lane].reset_end(SourceSoft, cycle + 1);
      foreach (queue[lane][i])
      if (queue[lane][i].first_grid + queue[lane][i].ev.start_off >= cycle - 2 && !queue[lane][i].moved)
        queue[lane][i].must_subst = 0;
    endfunction

    function bit idle();
      for (int s = 0; s < NLanes; s++) if (queue[s].size() != 0 || current[s] != null) return 0;
      return 1;
    endfunction

    // Cycle of the lane's next null beat in place of the instance's
    function longint first_null_beat(int lane);
      if (current[lane] != null && current[lane].cut_cycle >= 0 && expected[lane] != null)
        return current[lane].cut_cycle;
      foreach (queue[lane][i]) begin
        if (queue[lane][i].must_subst) return queue[lane][i].due();
        if (queue[lane][i].cut_cycle >= 0) return queue[lane][i].cut_cycle;
      end
      return -1;
    endfunction

    // Beat 47 of the lane's first event that is due to leave whole at or after a cycle
    function longint next_last_beat(int lane, longint from);
      if (current[lane] != null && current[lane].cut_cycle < 0 && !current[lane].must_subst &&
          current[lane].grid + Latency >= from)
        return current[lane].grid + Latency;
      foreach (queue[lane][i])
      if (!queue[lane][i].must_subst && queue[lane][i].cut_cycle < 0 &&
          queue[lane][i].grid + Latency >= from)
        return queue[lane][i].grid + Latency;
      return -1;
    endfunction

    // Copy of the instance that the event uses, from its start at the instance
    // ports three cycles after the header. Returns -1 when the parity does not fit.
    local function int choose_epoch(int lane, brm_event ev, bit parity);
      int e;
      e = epochs[lane].position(ev.start_cycle + DistStages);
      if (e < last_position[lane] || ((parity0 ^ e) & 1) != int'(parity)) return -1;
      return e;
    endfunction

    local function void begin_event(int lane, longint cycle, bit [47:0] tuser);
      brm_chip_expect x;
      int e;
      bit [15:0] flags;
      x = queue[lane].pop_front();
      current[lane] = x;
      beat[lane] = 0;
      last_first_beat[lane] = cycle;
      if (cycle != x.due())
        fail(lane, $sformatf("beat 0 at cycle %0d, expected at grid %0d + %0d = %0d", cycle,
                             x.grid, FirstBeat, x.due()));
      if (tuser[TuserSubst] && !x.must_subst)
        fail(lane, $sformatf("substituted event (TUSER %012h) where the instance should deliver", tuser));
      if (!tuser[TuserSubst] && x.must_subst)
        fail(lane, $sformatf("event delivered (TUSER %012h), expected a substituted null event", tuser));

      if (!tuser[TuserSubst]) x.delivered = 1;
      x.flags_seen = tuser[47:32];

      if (tuser[TuserSubst]) begin
        count_substituted(cycle);
        if (!x.not_taken) count_event(lane, x, predict_counts(lane, x));
        expected[lane] = null;
        flags = '0;
        flags[`BRM_FLAG_ERROR] = 1;
        flags[`BRM_FLAG_SUBST] = 1;
        expected_tuser[lane] = tuser_of(x.ev.start_id, flags);
        tuser_mask[lane] = ~(48'd1 << TuserEpoch);
        return;
      end

      e = choose_epoch(lane, x.ev, tuser[TuserEpoch]);
      if (e < 0) begin
        expected[lane] = model.predict(x.ev, epoch_cfg[last_epoch[lane]], tuser[TuserEpoch]);
        e = epochs[lane].position(x.ev.start_cycle + DistStages);
        fail(lane, $sformatf(
     "epoch parity %0d not expected: start at the instance in cycle %0d uses copy %0d made at cycle %0d, lane at copy %0d",
     tuser[TuserEpoch],
     x.ev.start_cycle + DistStages,
     e,
     epochs[lane].copy_at(e),
     last_position[lane]
     ));
      end
      last_position[lane] = e;
      last_epoch[lane] = epochs[lane].cfg_index[e];
      parity_seen[tuser[TuserEpoch]]++;
      expected[lane] = model.predict((x.played != null) ? x.played : x.ev, epoch_cfg[last_epoch[lane]], tuser[TuserEpoch]);
      if (x.played != null) begin
        expected[lane].flags[`BRM_FLAG_PLAYBACK] = 1;
        events_played++;
      end
      expected_tuser[lane] = tuser_of(x.ev.start_id, expected[lane].flags);
      tuser_mask[lane] = '1;
      if (x.must_clean && expected[lane].flags[`BRM_FLAG_ERROR])
        fail(lane, "stimulus of an event that must leave clean is flagged by the model");
      count_event(lane, x, expected[lane]);
    endfunction

    // Counts of an event that never shows its words at the output. Its flags,
    // truncation and link errors do not depend on the configuration epoch.
    local function brm_result predict_counts(int lane, brm_chip_expect x);
      return model.predict((x.played != null) ? x.played : x.ev, epoch_cfg[last_epoch[lane]], 0);
    endfunction

    // Increments of an event that the instance runs, each in its own cycle.
    // A reset of the instance after the increment clears it, and one before
    // it means the increment never happens, so an event cut short or about to
    // be cut counts nothing.
    local function void count_event(int lane, brm_chip_expect x, brm_result res);
      longint start;
      start = x.first_grid + x.ev.start_off + DistStages;
      counts[lane].add(InstEvents, x.first_grid + x.ev.start_off + CountEventsAt, start, 1);
      if (res.flags[`BRM_FLAG_ERROR] && !x.gave_way)
        counts[lane].add(InstFlagged, x.first_grid + CountFlaggedAt, start, 1);
      if (res.flags[`BRM_FLAG_OVERRUN])
        counts[lane].add(InstOverruns, x.first_grid + CountOverrunsAt, start, 1);
      x.counts_late = res.flags[`BRM_FLAG_ERROR] && !x.gave_way;
      for (int k = 0; k < NLinks; k++) begin
        counts[lane].add(link_err_reg(k, ErrCrc), x.first_grid + CountLinkErrAt, start, res.link_crc[k]);
        counts[lane].add(link_err_reg(k, ErrFraming), x.first_grid + CountLinkErrAt, start,
                         res.link_framing[k]);
        counts[lane].add(link_err_reg(k, ErrId), x.first_grid + CountLinkErrAt, start, res.link_id[k]);
      end
      for (int r = 0; r < NRegions; r++)
      for (int t = 0; t < 3; t++) begin
        counts[lane].add(trunc_reg(r, t), x.first_grid + CountTruncAt, start, res.drops[r][t]);
        if (res.drops[r][t] != 0) x.counts_late = 1;
      end
    endfunction

    local function void end_event(int lane, longint cycle);
      brm_chip_expect x;
      brm_result res;
      x = current[lane];
      res = expected[lane];
      if (cycle - x.grid != Latency)
        fail(lane, $sformatf("last beat at grid + %0d, expected + %0d", cycle - x.grid, Latency));
      if (cycle - x.grid < latency_min) latency_min = cycle - x.grid;
      if (cycle - x.grid > latency_max) latency_max = cycle - x.grid;
      events_out++;
      lane_out[lane]++;
      out_grid.push_back(x.grid);
      if (x.must_clean && res != null && x.cut_beat < 0) clean_seen[lane]++;
      if (x.cut_beat >= 0 || x.stream_cut_beat >= 0) begin
        events_cut++;
      end else if (res == null) begin
        events_subst++;
      end else begin
        last_whole[lane] = x;
        if (res.flags[`BRM_FLAG_ERROR]) begin
          events_flagged++;
          lane_flagged[lane]++;
        end
        if (res.flags[`BRM_FLAG_TRUNC]) events_trunc++;
      end
      current[lane] = null;
    endfunction

    // One cycle of one output lane
    function void sample(int lane, longint cycle, bit rst_n_last, bit [NStreams*64-1:0] tdata,
                         bit [NStreams-1:0] tvalid, bit [NStreams-1:0] tlast,
                         bit [NStreams*48-1:0] tuser);
      bit [47:0] tu;
      bit [63:0] exp_word;
      if (!rst_n_last) begin
        if (tvalid != 0) fail(lane, $sformatf("TVALID %b at cycle %0d, rst_n low in the cycle before", tvalid, cycle));
        return;
      end

      if (current[lane] == null) begin
        while (queue[lane].size() != 0 && queue[lane][0].due() <= cycle &&
               queue[lane][0].due() - last_first_beat[lane] < EventPeriod)
          drop(lane);
        while (queue[lane].size() != 0 && queue[lane][0].optional && queue[lane][0].due() < cycle)
          void'(queue[lane].pop_front());
        if (tvalid == 0) begin
          if (queue[lane].size() != 0 && queue[lane][0].due() < cycle)
            fail(lane, $sformatf("no output at cycle %0d, beat 0 was due at %0d", cycle, queue[lane][0].due()));
          return;
        end
        if (queue[lane].size() == 0)
          fail(lane, $sformatf("output beat at cycle %0d with no event expected, TUSER %012h", cycle, tuser[47:0]));
        if (queue[lane][0].optional && queue[lane][0].due() > cycle)
          fail(lane, $sformatf("output beat at cycle %0d before the optional event due at %0d", cycle, queue[lane][0].due()));
        begin_event(lane, cycle, tuser[47:0]);
      end else if (tvalid == 0) begin
        fail(lane, $sformatf("output stopped after beat %0d at cycle %0d", beat[lane] - 1, cycle));
      end

      if (tvalid != {NStreams{1'b1}})
        fail(lane, $sformatf("streams not aligned, TVALID %b at cycle %0d beat %0d", tvalid, cycle, beat[lane]));
      if (cycle == current[lane].cut_cycle && expected[lane] != null) begin
        current[lane].cut_beat = beat[lane];
        count_substituted(cycle);
        $display("lane %0d event %08h cut short at beat %0d, cycle %0d", lane,
                 current[lane].ev.start_id, beat[lane], cycle);
      end
      if (current[lane].cut_beat >= 0) begin
        check_cut_beat(lane, cycle, tdata, tlast, tuser);
        return;
      end
      if (cycle == current[lane].stream_cut_cycle && expected[lane] != null) begin
        current[lane].stream_cut_beat = beat[lane];
        count_substituted(cycle);
        $display("lane %0d event %08h streams %b cut short at beat %0d, cycle %0d", lane,
                 current[lane].ev.start_id, current[lane].stream_cut_mask, beat[lane], cycle);
      end

      for (int p = 0; p < NStreams; p++) begin
        tu = tuser[48*p+:48];
        observed[lane][p][beat[lane]] = tdata[64*p+:64];
        if (current[lane].stream_cut_beat >= 0 && current[lane].stream_cut_mask[p]) begin
          check_cut_stream(lane, p, tdata[64*p+:64], tlast[p], tu);
          continue;
        end
        if ((tu & tuser_mask[lane]) != (expected_tuser[lane] & tuser_mask[lane]))
          fail(lane, $sformatf("TUSER on stream %0d beat %0d: expected %012h observed %012h",
                               p, beat[lane], expected_tuser[lane], tu));
        if (tlast[p] != (beat[lane] == OutBeats - 1))
          fail(lane, $sformatf("TLAST %0d on stream %0d beat %0d", tlast[p], p, beat[lane]));
        exp_word = (expected[lane] == null) ? 64'h0 : expected[lane].words[p][beat[lane]];
        if (tdata[64*p+:64] != exp_word) begin
          for (int b = RegionBeats * (beat[lane] / RegionBeats); b <= beat[lane]; b++)
            $display("    stream %0d beat %2d expected %016h observed %016h", p, b,
                     (expected[lane] == null) ? 64'h0 : expected[lane].words[p][b], observed[lane][p][b]);
          fail(lane, $sformatf("candidate word on stream %0d beat %0d at cycle %0d: expected %016h observed %016h",
                               p, beat[lane], cycle, exp_word, tdata[64*p+:64]));
        end
      end
      beat[lane]++;
      if (beat[lane] == OutBeats) end_event(lane, cycle);
    endfunction

    // An event due under 60 cycles after the lane's last beat 0 leaves no
    // beat. Its instance runs it, and it counts once in SUBSTITUTED.
    local function void drop(int lane);
      brm_chip_expect x;
      x = queue[lane].pop_front();
      $display("lane %0d event %08h due at %0d, %0d cycles after the last beat 0, leaves no beat", lane,
               x.ev.start_id, x.due(), x.due() - last_first_beat[lane]);
      x.dropped = 1;
      events_dropped++;
      count_substituted(x.due());
      if (!x.not_taken) count_event(lane, x, predict_counts(lane, x));
    endfunction

    // Remaining beats of an event whose instance was reset during its output:
    // null words, the event id, error and substitution flags, TLAST on beat 47
    local function void check_cut_beat(int lane, longint cycle, bit [NStreams*64-1:0] tdata,
                                       bit [NStreams-1:0] tlast, bit [NStreams*48-1:0] tuser);
      bit [47:0] tu;
      for (int p = 0; p < NStreams; p++) begin
        tu = tuser[48*p+:48];
        observed[lane][p][beat[lane]] = tdata[64*p+:64];
        if (tu[`BRM_TUSER_ID] != current[lane].ev.start_id || !tu[TuserError] || !tu[TuserSubst] ||
            tu[TuserPlayback] || tu[47:42] != 0)
          fail(lane, $sformatf(
               "TUSER %012h on stream %0d beat %0d after the cut at beat %0d",
               tu,
               p,
               beat[lane],
               current[lane].cut_beat
               ));
        if (tlast[p] != (beat[lane] == OutBeats - 1))
          fail(lane, $sformatf(
               "TLAST %0d on stream %0d beat %0d after the cut", tlast[p], p, beat[lane]));
        if (tdata[64*p+:64] != 64'h0)
          fail(lane, $sformatf(
               "word %016h on stream %0d beat %0d after the cut at beat %0d",
               tdata[64*p+:64],
               p,
               beat[lane],
               current[lane].cut_beat
               ));
      end
      beat[lane]++;
      if (beat[lane] == OutBeats) end_event(lane, cycle);
    endfunction

    // One stream cut on its own keeps the event's TUSER flags and adds the
    // error and substitution bits
    local function void check_cut_stream(int lane, int p, bit [63:0] word, bit last, bit [47:0] tu);
      bit [47:0] expected_cut;
      expected_cut = expected_tuser[lane] | (48'd1 << TuserError) | (48'd1 << TuserSubst);
      if ((tu & tuser_mask[lane]) != (expected_cut & tuser_mask[lane]))
        fail(lane, $sformatf("TUSER on cut stream %0d beat %0d: expected %012h observed %012h", p,
                             beat[lane], expected_cut, tu));
      if (last != (beat[lane] == OutBeats - 1))
        fail(lane, $sformatf("TLAST %0d on cut stream %0d beat %0d", last, p, beat[lane]));
      if (word != 64'h0)
        fail(lane, $sformatf("word %016h on cut stream %0d beat %0d", word, p, beat[lane]));
    endfunction

    // SUBSTITUTED takes one count a cycle, so counts of lanes that meet wait
    // for the cycles that follow
    local function void count_substituted(longint cycle);
      longint landing;
      landing = cycle + CountSubstAt;
      if (landing <= subst_landing) landing = subst_landing + 1;
      subst_landing = landing;
      chip_counts.add(RegSubstituted, landing, cycle, 1);
    endfunction

    // ORDER_ERRORS, for an order error seen on a beat that leaves (or would
    // leave) in the given cycle, queued the same way
    function longint count_order(longint cycle);
      longint landing;
      landing = cycle + CountOrderAt;
      if (landing <= order_landing) landing = order_landing + 1;
      order_landing = landing;
      chip_counts.add(RegOrderErrors, landing, cycle, 1);
      return landing;
    endfunction

    // Counter values as a read returns them. An instance counter is read one
    // cycle later than a chip counter.
    function bit [31:0] counter_value(int lane, bit [11:0] addr, longint access = -1);
      return 32'(counts[lane].value(addr, (access < 0) ? now : access + 1));
    endfunction

    function bit [31:0] chip_counter(bit [15:0] addr, longint access = -1);
      return 32'(chip_counts.value(addr, (access < 0) ? now : access));
    endfunction

    // Events that left whole and whose jet or tau beats were due to leave
    // at the given latency from the grid point. An rst_n that falls in the
    // cycle of candidate beat 47 or later, before that latency, loses them.
    function int events_kept(int latency);
      int kept;
      bit lost;
      kept = 0;
      foreach (out_grid[i]) begin
        lost = 0;
        foreach (rst_falls[j]) if (rst_falls[j] >= out_grid[i] + Latency && rst_falls[j] < out_grid[i] + latency) lost = 1;
        if (!lost) kept++;
      end
      return kept;
    endfunction

    // Landing cycles of the increments that strobe their counter
    local function cycle_queue_t strobe_cycles(brm_count_log log, int counter);
      cycle_queue_t cycles;
      if (!log.at.exists(counter)) return cycles;
      foreach (log.at[counter][i])
      if (log.strobes(log.since[counter][i], log.at[counter][i])) cycles.push_back(log.at[counter][i]);
      return cycles;
    endfunction

    // IRQ_STATUS sets from every count the model has seen
    function void irq_collect();
      for (int s = 0; s < NLanes; s++) irq.sets[s] = strobe_cycles(counts[s], InstFlagged);
      irq.sets[IrqTmError] = strobe_cycles(chip_counts, RegTmErrors);
      irq.sets[IrqOrderError] = strobe_cycles(chip_counts, RegOrderErrors);
      irq.sets[IrqSubstituted] = strobe_cycles(chip_counts, RegSubstituted);
      irq.sets[IrqCommitDone] = irq.commit_done;
    endfunction

    // SOFT_RESET writes that set a bit, by the first cycle in which the
    // counters read zero (access phase + 3) less the landing of a FLAGGED
    // count of an event that started before. Only landings of a bit that was
    // clear in the cycle before are counted, because otherwise no read could
    // tell.
    function void soft_edges(ref int hits[3]);
      longint landing;
      longint offset;
      int s;
      foreach (soft_set_lane[n]) begin
        s = soft_set_lane[n];
        if (!counts[s].at.exists(InstFlagged)) continue;
        foreach (counts[s].at[InstFlagged][i]) begin
          landing = counts[s].at[InstFlagged][i];
          offset = soft_set_access[n] + 3 - landing;
          if (offset < -1 || offset > 1 || counts[s].since[InstFlagged][i] >= soft_set_access[n] + 2) continue;
          if (!irq.status(s, landing - 1)) hits[offset+1]++;
        end
      end
    endfunction
  endclass

  // Jets expected of one event, from its candidates as they left
  class brm_jet_expect;
    int lane;
    bit [31:0] id;
    longint grid;
    longint first;
    int cfg_index;
    jet_cfg_t cfg;
    bit [63:0] jets[JetBeats];
    bit [47:0] tuser;
    bit failed;
  endclass

  // Jet stream of every output lane against the jet model. It reads the
  // lane's candidate streams at the chip ports, takes the grid point and the
  // configuration banks from the chip scoreboard and adds JET_OVERFLOW counts
  // to its chip counter log.
  class brm_jet_scoreboard;
    localparam int MaxPrinted = 40;

    brm_chip_scoreboard chip;

    // Event being collected on each lane
    bit collecting[NLanes];
    int cand_beat[NLanes];
    longint cand_first[NLanes];
    longint grid[NLanes];
    int own_index[NLanes];
    bit [31:0] id[NLanes];
    bit parity[NLanes];
    bit [9:0] flags[NLanes];
    bit [63:0] cand[NLanes][JetCands];

    brm_jet_expect pending[NLanes][$];
    bit watch[NLanes][bit [31:0]];
    brm_jet_expect watched[NLanes][bit [31:0]];

    // Results
    int events;
    int lane_events[NLanes];
    int events_with_jets;
    int jets_found;
    int events_flagged;
    int lane_subst[NLanes];
    int lane_overflow[NLanes];
    int events_overflow;
    int events_sensitive;
    int cfg_events[bit [35:0]];
    int cfg_with_jets[bit [35:0]];
    int events_lost;
    int latency_checks;
    longint latency_min;
    longint latency_max;
    int errors;
    int failed_events;
    int printed;

    function new(brm_chip_scoreboard scoreboard);
      chip = scoreboard;
      latency_min = 1 << 30;
      latency_max = -1;
    endfunction

    local function void mismatch(int lane, longint cycle, brm_jet_expect e, string what);
      errors++;
      if (e != null && !e.failed) begin
        e.failed = 1;
        failed_events++;
      end
      if (printed >= MaxPrinted) return;
      printed++;
      if (e == null) $display("JET MISMATCH lane %0d cycle %0d: %s", lane, cycle, what);
      else
        $display("JET MISMATCH lane %0d event %08h (grid point %0d, jet beat 0 due at %0d, JET_SEED %0d JET_CONE %0d) cycle %0d: %s",
                 lane, e.id, e.grid, e.first, e.cfg.seed, e.cfg.cone, cycle, what);
      if (printed == MaxPrinted) $display("JET MISMATCH: further mismatches are counted only");
    endfunction

    // Unflagged events that used a configuration
    function int used_cfg(int seed, int cone);
      jet_cfg_t c;
      c.seed = 20'(seed);
      c.cone = 16'(cone);
      return cfg_events.exists(c) ? cfg_events[c] : 0;
    endfunction

    function void print_configurations();
      foreach (cfg_events[c])
        $display("jet configuration JET_SEED %0d JET_CONE %0d: %0d unflagged events, %0d of them with jets",
                 c[19:0], c[35:20], cfg_events[c], cfg_with_jets.exists(c) ? cfg_with_jets[c] : 0);
    endfunction

    function void watch_event(int lane, bit [31:0] event_id);
      watch[lane][event_id] = 1;
    endfunction

    function bit idle();
      for (int s = 0; s < NLanes; s++) if (collecting[s] || pending[s].size() != 0) return 0;
      return 1;
    endfunction

    // rst_n: the event being collected and every jet event in flight are lost
    function void on_rst();
      for (int s = 0; s < NLanes; s++) begin
        events_lost += pending[s].size() + int'(collecting[s]);
        pending[s].delete();
        collecting[s] = 0;
      end
    endfunction

    // Jet beat 0 of the earliest event with the overflow bit that is due at
    // or after a cycle, or -1
    function longint next_overflow(longint from, output int lane);
      longint found;
      found = -1;
      lane  = -1;
      for (int s = 0; s < NLanes; s++)
      foreach (pending[s][i])
      if (pending[s][i].tuser[TuserJetOverflow] && pending[s][i].first >= from &&
          (found < 0 || pending[s][i].first < found)) begin
        found = pending[s][i].first;
        lane  = s;
      end
      return found;
    endfunction

    // Jet beat 0 of the earliest event in flight due at or after a cycle, or -1
    function longint next_jets(longint from, output int lane);
      longint found;
      found = -1;
      lane  = -1;
      for (int s = 0; s < NLanes; s++)
      foreach (pending[s][i])
      if (pending[s][i].first >= from && (found < 0 || pending[s][i].first < found)) begin
        found = pending[s][i].first;
        lane  = s;
      end
      return found;
    endfunction

    // One cycle of every lane, after the chip scoreboard has seen its candidates
    function void sample_all(longint cycle, bit rst_n_last, bit [OutStreams*64-1:0] cand_tdata,
                             bit [OutStreams-1:0] cand_tvalid, bit [OutStreams*48-1:0] cand_tuser,
                             bit [NLanes*64-1:0] tdata, bit [NLanes-1:0] tvalid, bit [NLanes-1:0] tlast,
                             bit [NLanes*48-1:0] tuser);
      for (int s = 0; s < NLanes; s++)
      sample(s, cycle, rst_n_last, cand_tdata[NStreams*64*s+:NStreams*64], cand_tvalid[NStreams*s+:NStreams],
             cand_tuser[NStreams*48*s+:NStreams*48], tdata[64*s+:64], tvalid[s], tlast[s], tuser[48*s+:48]);
    endfunction

    function void sample(int lane, longint cycle, bit rst_n_last, bit [NStreams*64-1:0] cand_tdata,
                         bit [NStreams-1:0] cand_tvalid, bit [NStreams*48-1:0] cand_tuser,
                         bit [63:0] tdata, bit tvalid, bit tlast, bit [47:0] tuser);
      if (!tvalid && (tdata != 0 || tuser != 0))
        mismatch(lane, cycle, null, $sformatf("jet TDATA %016h TUSER %012h with TVALID low", tdata, tuser));
      if (!rst_n_last) begin
        if (tvalid) mismatch(lane, cycle, null, "jet TVALID high, rst_n low in the cycle before");
        return;
      end
      collect(lane, cycle, cand_tdata, cand_tvalid, cand_tuser);
      check(lane, cycle, tdata, tvalid, tlast, tuser);
    endfunction

    local function void collect(int lane, longint cycle, bit [NStreams*64-1:0] tdata,
                                bit [NStreams-1:0] tvalid, bit [NStreams*48-1:0] tuser);
      brm_chip_expect x;
      if (!collecting[lane]) begin
        if (!tvalid[0]) return;
        x = chip.current[lane];
        collecting[lane] = 1;
        cand_beat[lane] = 0;
        cand_first[lane] = cycle;
        grid[lane] = (x != null) ? x.grid : -1;
        own_index[lane] = (x != null && chip.expected[lane] != null) ? chip.last_epoch[lane] : -1;
        id[lane] = tuser[`BRM_TUSER_ID];
        parity[lane] = tuser[TuserEpoch];
        flags[lane] = '0;
      end else if (!tvalid[0]) begin
        mismatch(lane, cycle, null, $sformatf("candidate stream 0 stopped after beat %0d", cand_beat[lane] - 1));
        collecting[lane] = 0;
        return;
      end

      for (int p = 0; p < NStreams; p++) begin
        cand[lane][OutBeats*p+cand_beat[lane]] = tdata[64*p+:64];
        flags[lane] |= tuser[48*p+`BRM_ID_W+:`BRM_JET_FLAGS_W];
      end
      cand_beat[lane]++;
      if (cand_beat[lane] == OutBeats) begin
        predict(lane);
        collecting[lane] = 0;
      end
    endfunction

    local function void predict(int lane);
      brm_jet_expect e;
      jet_cfg_t other;
      bit [63:0] words[JetCands];
      bit [63:0] other_jets[JetBeats];
      bit [47:0] other_tuser;
      bit differs;
      e = new();
      e.lane = lane;
      e.id = id[lane];
      e.grid = grid[lane];
      e.first = cand_first[lane] + JetFirstBeat;
      e.cfg_index = chip.cfg_bank(lane, parity[lane], cand_first[lane]);
      e.cfg = chip.jet_cfg_of(e.cfg_index);
      words = cand[lane];
      brm_jet_pkg::brm_jet_model::find(words, id[lane], flags[lane], e.cfg.seed, e.cfg.cone, e.jets, e.tuser);
      pending[lane].push_back(e);
      if (!flags[lane][`BRM_FLAG_ERROR]) begin
        cfg_events[e.cfg]++;
        if (e.jets[0] != 0) cfg_with_jets[e.cfg]++;
      end

      // A delivered event finds its own epoch in the bank of its parity
      if (!flags[lane][`BRM_FLAG_ERROR] && own_index[lane] >= 0 && e.cfg_index != own_index[lane])
        mismatch(lane, cand_first[lane], e, $sformatf(
                 "bank of parity %0d holds configuration %0d at candidate beat 0, the event's epoch has %0d",
                 parity[lane], e.cfg_index, own_index[lane]));

      // Events whose jets the other bank would change
      other = chip.jet_cfg_of(chip.cfg_bank(lane, !parity[lane], cand_first[lane]));
      if (flags[lane][`BRM_FLAG_ERROR] || other == e.cfg) return;
      brm_jet_pkg::brm_jet_model::find(words, id[lane], flags[lane], other.seed, other.cone, other_jets,
                                       other_tuser);
      differs = (other_tuser != e.tuser);
      for (int k = 0; k < JetBeats; k++) if (other_jets[k] != e.jets[k]) differs = 1;
      if (differs) events_sensitive++;
    endfunction

    local function void check(int lane, longint cycle, bit [63:0] tdata, bit tvalid, bit tlast,
                              bit [47:0] tuser);
      brm_jet_expect e;
      int k;
      e = (pending[lane].size() != 0) ? pending[lane][0] : null;
      if (e == null || cycle < e.first) begin
        if (tvalid)
          mismatch(lane, cycle, null, $sformatf("jet beat with no jet event due, TDATA %016h TUSER %012h%s",
                   tdata, tuser, (e == null) ? "" : $sformatf(", next event %08h due at %0d", e.id, e.first)));
        return;
      end

      k = int'(cycle - e.first);
      if (!tvalid) begin
        mismatch(lane, cycle, e, $sformatf("jet beat %0d missing, expected TDATA %016h TUSER %012h", k,
                 e.jets[k], e.tuser));
      end else begin
        if (tdata != e.jets[k])
          mismatch(lane, cycle, e, $sformatf("jet beat %0d TDATA: expected %016h observed %016h", k,
                   e.jets[k], tdata));
        if (tuser != e.tuser)
          mismatch(lane, cycle, e, $sformatf("jet beat %0d TUSER: expected %012h observed %012h", k,
                   e.tuser, tuser));
        if (tlast != (k == JetBeats - 1))
          mismatch(lane, cycle, e, $sformatf("jet beat %0d TLAST %0d", k, tlast));
      end
      if (k == 0)
        chip.chip_counts.add(int'(jet_overflow_reg(lane)), cycle + 1, cycle, longint'(e.tuser[TuserJetOverflow]));
      if (k == JetBeats - 1) finish(lane, cycle, e);
    endfunction

    local function void finish(int lane, longint cycle, brm_jet_expect e);
      int found;
      void'(pending[lane].pop_front());
      events++;
      lane_events[lane]++;
      found = 0;
      for (int k = 0; k < JetBeats; k++) if (e.jets[k] != 0) found++;
      jets_found += found;
      if (found != 0) events_with_jets++;
      if (e.tuser[TuserError]) begin
        events_flagged++;
        if (found != 0 || e.tuser[TuserJetOverflow])
          mismatch(lane, cycle, e, "model: a flagged event with jets or the overflow bit");
      end
      if (e.tuser[TuserSubst]) lane_subst[lane]++;
      if (e.tuser[TuserJetOverflow]) begin
        lane_overflow[lane]++;
        events_overflow++;
      end
      if (e.grid >= 0) begin
        latency_checks++;
        if (cycle - e.grid != JetLatency)
          mismatch(lane, cycle, e, $sformatf("jet beat 15 at grid + %0d, expected + %0d", cycle - e.grid, JetLatency));
        if (cycle - e.grid < latency_min) latency_min = cycle - e.grid;
        if (cycle - e.grid > latency_max) latency_max = cycle - e.grid;
      end
      if (watch[lane].exists(e.id)) watched[lane][e.id] = e;
    endfunction
  endclass

  // Taus expected of one event, from its candidates as they left
  class brm_tau_expect;
    int lane;
    bit [31:0] id;
    longint grid;
    longint first;
    int cfg_index;
    tau_cfg_t cfg;
    bit [63:0] taus[TauBeats];
    bit [47:0] tuser;
    bit failed;
    tau_decay_t decays[$];
  endclass

  // Tau stream of every output lane against the tau model, in the same way
  // as the jet scoreboard, with TAU_OVERFLOW counts in the chip counter log
  class brm_tau_scoreboard;
    localparam int MaxPrinted = 40;

    brm_chip_scoreboard chip;

    // Event being collected on each lane
    bit collecting[NLanes];
    int cand_beat[NLanes];
    longint cand_first[NLanes];
    longint grid[NLanes];
    int own_index[NLanes];
    bit [31:0] id[NLanes];
    bit parity[NLanes];
    bit [9:0] flags[NLanes];
    bit [63:0] cand[NLanes][JetCands];
    tau_decay_t decays[NLanes][$];

    brm_tau_expect pending[NLanes][$];
    bit watch[NLanes][bit [31:0]];
    brm_tau_expect watched[NLanes][bit [31:0]];

    // Results
    int events;
    int lane_events[NLanes];
    int events_with_taus;
    int taus_found;
    int events_full;
    int events_flagged;
    int lane_subst[NLanes];
    int lane_overflow[NLanes];
    int events_overflow;
    int events_sensitive;
    int isolated;
    int modes[8];
    int prongs[16];
    int cfg_events[bit [`BRM_TAU_CFG_W-1:0]];
    int cfg_with_taus[bit [`BRM_TAU_CFG_W-1:0]];
    int events_lost;
    int latency_checks;
    longint latency_min;
    longint latency_max;
    int errors;
    int failed_events;
    int printed;

    // Generated taus by their decay mode: in unflagged and in flagged events,
    // and those found as a tau word seeded by their leading prong, with the
    // decay mode of that word
    int decays_sent[8];
    int decays_flagged[8];
    int decays_found[8];
    int decay_words[8][8];

    function new(brm_chip_scoreboard scoreboard);
      chip = scoreboard;
      latency_min = 1 << 30;
      latency_max = -1;
    endfunction

    local function void mismatch(int lane, longint cycle, brm_tau_expect e, string what);
      errors++;
      if (e != null && !e.failed) begin
        e.failed = 1;
        failed_events++;
      end
      if (printed >= MaxPrinted) return;
      printed++;
      if (e == null) $display("TAU MISMATCH lane %0d cycle %0d: %s", lane, cycle, what);
      else
        $display("TAU MISMATCH lane %0d event %08h (grid point %0d, tau beat 0 due at %0d, %s) cycle %0d: %s",
                 lane, e.id, e.grid, e.first, tau_cfg_text(e.cfg), cycle, what);
      if (printed == MaxPrinted) $display("TAU MISMATCH: further mismatches are counted only");
    endfunction

    // The class model of the tau builder
    local function void model(bit [63:0] words[JetCands], bit [31:0] event_id, bit [9:0] event_flags,
                              tau_cfg_t cfg, output bit [63:0] taus[TauBeats], output bit [47:0] tuser);
      brm_tau_pkg::brm_tau_model::build(words, event_id, event_flags, cfg, taus, tuser);
    endfunction

    // Unflagged events that used a configuration
    function int used_cfg(tau_cfg_t c);
      return cfg_events.exists(c) ? cfg_events[c] : 0;
    endfunction

    function void print_configurations();
      foreach (cfg_events[c])
        $display("tau configuration %s: %0d unflagged events, %0d of them with taus", tau_cfg_text(c),
                 cfg_events[c], cfg_with_taus.exists(c) ? cfg_with_taus[c] : 0);
      $display("tau decay modes 0 to 5: %0d %0d %0d %0d %0d %0d, %0d isolated, %0d events with 8 taus",
               modes[0], modes[1], modes[2], modes[3], modes[4], modes[5], isolated, events_full);
    endfunction

    // Words of generated taus by decay mode, and for one prong, one prong
    // with neutral pions and three prongs in total
    function int found_words(int mode);
      int n;
      n = 0;
      for (int g = 0; g < 8; g++) n += decay_words[g][mode];
      return n;
    endfunction

    function int found_three_prongs();
      return found_words(`BRM_TAU_MODE_THREE) + found_words(`BRM_TAU_MODE_THREE_PI0);
    endfunction

    function void print_decays();
      string line;
      line = "tau words by prong count 1 to 15:";
      for (int n = 1; n < 16; n++) line = {line, $sformatf(" %0d", prongs[n])};
      $display("%s", line);
      foreach (decays_sent[g]) begin
        if (decays_sent[g] == 0 && decays_flagged[g] == 0) continue;
        $display("generated taus of decay mode %0d: %0d in unflagged events, %0d found, their words of modes 0 to 5: %0d %0d %0d %0d %0d %0d, %0d more in flagged events",
                 g, decays_sent[g], decays_found[g], decay_words[g][0], decay_words[g][1], decay_words[g][2],
                 decay_words[g][3], decay_words[g][4], decay_words[g][5], decays_flagged[g]);
      end
      $display("words of generated taus: %0d one prong, %0d one prong with neutral pions, %0d three prongs",
               found_words(`BRM_TAU_MODE_ONE), found_words(`BRM_TAU_MODE_ONE_PI0), found_three_prongs());
    endfunction

    function void watch_event(int lane, bit [31:0] event_id);
      watch[lane][event_id] = 1;
    endfunction

    function bit idle();
      for (int s = 0; s < NLanes; s++) if (collecting[s] || pending[s].size() != 0) return 0;
      return 1;
    endfunction

    // rst_n: the event being collected and every tau event in flight are lost
    function void on_rst();
      for (int s = 0; s < NLanes; s++) begin
        events_lost += pending[s].size() + int'(collecting[s]);
        pending[s].delete();
        collecting[s] = 0;
      end
    endfunction

    // Tau beat 0 of the earliest event in flight due at or after a cycle, or
    // -1. With overflow set, only events with the overflow bit count.
    function longint next_taus(longint from, bit overflow, output int lane);
      longint found;
      found = -1;
      lane  = -1;
      for (int s = 0; s < NLanes; s++)
      foreach (pending[s][i])
      if ((!overflow || pending[s][i].tuser[TuserTauOverflow]) && pending[s][i].first >= from &&
          (found < 0 || pending[s][i].first < found)) begin
        found = pending[s][i].first;
        lane  = s;
      end
      return found;
    endfunction

    function void sample_all(longint cycle, bit rst_n_last, bit [OutStreams*64-1:0] cand_tdata,
                             bit [OutStreams-1:0] cand_tvalid, bit [OutStreams*48-1:0] cand_tuser,
                             bit [NLanes*64-1:0] tdata, bit [NLanes-1:0] tvalid, bit [NLanes-1:0] tlast,
                             bit [NLanes*48-1:0] tuser);
      for (int s = 0; s < NLanes; s++)
      sample(s, cycle, rst_n_last, cand_tdata[NStreams*64*s+:NStreams*64], cand_tvalid[NStreams*s+:NStreams],
             cand_tuser[NStreams*48*s+:NStreams*48], tdata[64*s+:64], tvalid[s], tlast[s], tuser[48*s+:48]);
    endfunction

    function void sample(int lane, longint cycle, bit rst_n_last, bit [NStreams*64-1:0] cand_tdata,
                         bit [NStreams-1:0] cand_tvalid, bit [NStreams*48-1:0] cand_tuser,
                         bit [63:0] tdata, bit tvalid, bit tlast, bit [47:0] tuser);
      if (!tvalid && (tdata != 0 || tuser != 0))
        mismatch(lane, cycle, null, $sformatf("tau TDATA %016h TUSER %012h with TVALID low", tdata, tuser));
      if (!rst_n_last) begin
        if (tvalid) mismatch(lane, cycle, null, "tau TVALID high, rst_n low in the cycle before");
        return;
      end
      collect(lane, cycle, cand_tdata, cand_tvalid, cand_tuser);
      check(lane, cycle, tdata, tvalid, tlast, tuser);
    endfunction

    local function void collect(int lane, longint cycle, bit [NStreams*64-1:0] tdata,
                                bit [NStreams-1:0] tvalid, bit [NStreams*48-1:0] tuser);
      brm_chip_expect x;
      if (!collecting[lane]) begin
        if (!tvalid[0]) return;
        x = chip.current[lane];
        collecting[lane] = 1;
        cand_beat[lane] = 0;
        cand_first[lane] = cycle;
        grid[lane] = (x != null) ? x.grid : -1;
        own_index[lane] = (x != null && chip.expected[lane] != null) ? chip.last_epoch[lane] : -1;
        id[lane] = tuser[`BRM_TUSER_ID];
        parity[lane] = tuser[TuserEpoch];
        flags[lane] = '0;
        decays[lane].delete();
        if (x != null) decays[lane] = (x.played != null) ? x.played.taus : x.ev.taus;
      end else if (!tvalid[0]) begin
        mismatch(lane, cycle, null, $sformatf("candidate stream 0 stopped after beat %0d", cand_beat[lane] - 1));
        collecting[lane] = 0;
        return;
      end

      for (int p = 0; p < NStreams; p++) begin
        cand[lane][OutBeats*p+cand_beat[lane]] = tdata[64*p+:64];
        flags[lane] |= tuser[48*p+`BRM_ID_W+:`BRM_JET_FLAGS_W];
      end
      cand_beat[lane]++;
      if (cand_beat[lane] == OutBeats) begin
        predict(lane);
        collecting[lane] = 0;
      end
    endfunction

    local function void predict(int lane);
      brm_tau_expect e;
      tau_cfg_t other;
      bit [63:0] words[JetCands];
      bit [63:0] other_taus[TauBeats];
      bit [47:0] other_tuser;
      bit differs;
      e = new();
      e.lane = lane;
      e.id = id[lane];
      e.grid = grid[lane];
      e.first = cand_first[lane] + TauFirstBeat;
      e.cfg_index = chip.cfg_bank(lane, parity[lane], cand_first[lane]);
      e.cfg = chip.tau_cfg_of(e.cfg_index);
      e.decays = decays[lane];
      words = cand[lane];
      model(words, id[lane], flags[lane], e.cfg, e.taus, e.tuser);
      pending[lane].push_back(e);
      if (!flags[lane][`BRM_FLAG_ERROR]) begin
        cfg_events[e.cfg]++;
        if (e.taus[0] != 0) cfg_with_taus[e.cfg]++;
      end

      // A delivered event finds its own epoch in the bank of its parity
      if (!flags[lane][`BRM_FLAG_ERROR] && own_index[lane] >= 0 && e.cfg_index != own_index[lane])
        mismatch(lane, cand_first[lane], e, $sformatf(
                 "bank of parity %0d holds configuration %0d at candidate beat 0, the event's epoch has %0d",
                 parity[lane], e.cfg_index, own_index[lane]));

      // Events whose taus the other bank would change
      other = chip.tau_cfg_of(chip.cfg_bank(lane, !parity[lane], cand_first[lane]));
      if (flags[lane][`BRM_FLAG_ERROR] || other == e.cfg) return;
      model(words, id[lane], flags[lane], other, other_taus, other_tuser);
      differs = (other_tuser != e.tuser);
      for (int k = 0; k < TauBeats; k++) if (other_taus[k] != e.taus[k]) differs = 1;
      if (differs) events_sensitive++;
    endfunction

    local function void check(int lane, longint cycle, bit [63:0] tdata, bit tvalid, bit tlast,
                              bit [47:0] tuser);
      brm_tau_expect e;
      int k;
      e = (pending[lane].size() != 0) ? pending[lane][0] : null;
      if (e == null || cycle < e.first) begin
        if (tvalid)
          mismatch(lane, cycle, null, $sformatf("tau beat with no tau event due, TDATA %016h TUSER %012h%s",
                   tdata, tuser, (e == null) ? "" : $sformatf(", next event %08h due at %0d", e.id, e.first)));
        return;
      end

      k = int'(cycle - e.first);
      if (!tvalid) begin
        mismatch(lane, cycle, e, $sformatf("tau beat %0d missing, expected TDATA %016h TUSER %012h", k,
                 e.taus[k], e.tuser));
      end else begin
        if (tdata != e.taus[k])
          mismatch(lane, cycle, e, $sformatf("tau beat %0d TDATA: expected %016h observed %016h", k,
                   e.taus[k], tdata));
        if (tuser != e.tuser)
          mismatch(lane, cycle, e, $sformatf("tau beat %0d TUSER: expected %012h observed %012h", k,
                   e.tuser, tuser));
        if (tlast != (k == TauBeats - 1))
          mismatch(lane, cycle, e, $sformatf("tau beat %0d TLAST %0d", k, tlast));
      end
      if (k == 0)
        chip.chip_counts.add(int'(tau_overflow_reg(lane)), cycle + 1, cycle, longint'(e.tuser[TuserTauOverflow]));
      if (k == TauBeats - 1) finish(lane, cycle, e);
    endfunction

    // A generated tau is found when a word of its event has the eta and phi
    // of its leading prong, which seeds that tau
    local function void count_decays(brm_tau_expect e);
      foreach (e.decays[i]) begin
        if (e.tuser[TuserError]) begin
          decays_flagged[e.decays[i].mode]++;
          continue;
        end
        decays_sent[e.decays[i].mode]++;
        for (int k = 0; k < TauBeats; k++) begin
          if (e.taus[k] == 0 || int'($signed(e.taus[k][`BRM_TAU_WETA])) != e.decays[i].eta ||
              int'($signed(e.taus[k][`BRM_TAU_WPHI])) != e.decays[i].phi)
            continue;
          decays_found[e.decays[i].mode]++;
          decay_words[e.decays[i].mode][e.taus[k][`BRM_TAU_WMODE]]++;
          break;
        end
      end
    endfunction

    local function void finish(int lane, longint cycle, brm_tau_expect e);
      int found;
      void'(pending[lane].pop_front());
      events++;
      lane_events[lane]++;
      found = 0;
      for (int k = 0; k < TauBeats; k++) begin
        if (e.taus[k] == 0) continue;
        found++;
        modes[e.taus[k][`BRM_TAU_WMODE]]++;
        prongs[e.taus[k][`BRM_TAU_WPRONGS]]++;
        if (e.taus[k][`BRM_TAU_WISOLATED]) isolated++;
      end
      count_decays(e);
      taus_found += found;
      if (found != 0) events_with_taus++;
      if (found == TauBeats) events_full++;
      if (e.tuser[TuserError]) begin
        events_flagged++;
        if (found != 0 || e.tuser[TuserTauOverflow])
          mismatch(lane, cycle, e, "model: a flagged event with taus or the overflow bit");
      end
      if (e.tuser[TuserSubst]) lane_subst[lane]++;
      if (e.tuser[TuserTauOverflow]) begin
        lane_overflow[lane]++;
        events_overflow++;
      end
      if (e.grid >= 0) begin
        latency_checks++;
        if (cycle - e.grid != TauLatency)
          mismatch(lane, cycle, e, $sformatf("tau beat 7 at grid + %0d, expected + %0d", cycle - e.grid, TauLatency));
        if (cycle - e.grid < latency_min) latency_min = cycle - e.grid;
        if (cycle - e.grid > latency_max) latency_max = cycle - e.grid;
      end
      if (watch[lane].exists(e.id)) watched[lane][e.id] = e;
    endfunction
  endclass

  // Injection plans for the chip-level tests
  class brm_chip_sequence;
    // Sparse link errors: no lane gets two in a row, so the event after each one is clean
    static function void link_errors(brm_lane_driver lanes, int per_lane_events, int every);
      string kinds[3];
      int n;
      kinds = '{"crc", "crc", "hdr_id"};
      n = 0;
      for (int s = 0; s < NLanes; s++) begin
        for (int e = 4 + s; e < per_lane_events - 6; e += every) begin
          lanes.inject[s][e] = kinds[n % 3];
          n++;
        end
      end
      lanes.inject[2][7] = "tm_stray";
      lanes.inject[5][13] = "tm_stray";
    endfunction
  endclass

endpackage
`default_nettype wire
