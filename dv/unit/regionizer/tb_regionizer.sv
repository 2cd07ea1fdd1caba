`default_nettype none
// Regionizer unit testbench
`include "brm_defs.vh"

module tb_regionizer;
  import brm_region_model_pkg::*;

  localparam int Period = `BRM_EVENT_PERIOD;
  localparam int NumLinks = `BRM_N_OBJ_LINKS;
  localparam int EvtLast = `BRM_EVT_WINDOW - 1;
  localparam int Deadline = `BRM_T_DEADLINE;
  localparam int CloseTime = `BRM_T_CLOSE;
  localparam int SlotPeriod = `BRM_SLOT_PERIOD;
  localparam int PayloadW = `BRM_PAYLOAD_W;
  localparam int RobjW = `BRM_ROBJ_W;
  localparam int DropW = `BRM_DROP_W;
  localparam int LateW = `BRM_LATE_W;
  localparam int OverrunClose = 45;
  localparam int LightTracks = 6;
  localparam int LightClusters = 8;
  localparam int LateTypeEvents = 24;
  localparam int EdgeEvents = 4;
  localparam int ResetCycles = 6;
  localparam int ReceiverLatency = 2;
  localparam int WatchdogCycles = 400_000;
  localparam int DefaultSeed = 20_003;

  typedef enum int {
    TIME_EARLY,
    TIME_LATE,
    TIME_RANDOM,
    TIME_RECEIVER
  } timing_e;

  typedef enum int {
    GEO_ONE_REGION,
    GEO_RANDOM,
    GEO_BOUNDARY,
    GEO_CORNER
  } geometry_e;

  localparam int ItemNone = 0;
  localparam int ItemObject = 1;
  localparam int ItemClose = 2;

  // Receiver-side items of one event, by link and cycle
  class region_event;
    string label;
    int item[NumLinks][Period];
    logic [PayloadW-1:0] data[NumLinks][Period];
    int pos[NumLinks][Period];
    int late_seen[NumRegions][NumTypes];
    brm_region_model model;

    // What each store saw of the event, for a model cut at the store ports
    bit cut_at_store;
    robj_t arrived[NumRegions][NumTypes][$];
    bit [NumTypes-1:0] store_closed[NumRegions];
    bit [NumTypes-1:0] store_forced[NumRegions];

    function new(string name);
      label = name;
      model = new();
      foreach (item[k, t]) item[k][t] = ItemNone;
    endfunction

    function string region_stimulus(int region, int kind);
      string s = "";
      for (int k = 0; k < NumLinks; k++)
        for (int t = 0; t < Period; t++)
          if (item[k][t] == ItemObject && link_type(k) == kind) begin
            logic [NumRegions-1:0] mask;
            int core;
            geometry(data[k][t], mask, core);
            if (mask[region])
              s = {s, $sformatf("\n    t=%0d link %0d pos %0d pt %0d eta %0d phi %0d", t, k,
                                pos[k][t], data[k][t][`BRM_OBJ_PT], payload_eta(data[k][t]),
                                payload_phi(data[k][t]))};
          end
      return s;
    endfunction
  endclass

  // Geometry pools
  int boundary_q[$];
  int boundary_eta[$];

  function automatic void make_pools();
    for (int k = 0; k < `BRM_N_SECTORS; k++) begin
      int edges[8] = '{
          SectorWidth * k - Halo - 1,
          SectorWidth * k - Halo,
          SectorWidth * k - 1,
          SectorWidth * k,
          SectorWidth * (k + 1) - 1,
          SectorWidth * (k + 1),
          SectorWidth * (k + 1) + Halo - 1,
          SectorWidth * (k + 1) + Halo
      };
      foreach (edges[i]) boundary_q.push_back(modulo(edges[i], PhiPeriod));
    end
    boundary_eta = '{
        -EtaSplit - Halo - 1,
        -EtaSplit - Halo,
        -EtaSplit - 1,
        -EtaSplit,
        -EtaSplit + Halo - 1,
        -EtaSplit + Halo,
        EtaSplit - Halo - 1,
        EtaSplit - Halo,
        EtaSplit - 1,
        EtaSplit,
        EtaSplit + Halo - 1,
        EtaSplit + Halo
    };
  endfunction

  // Phi field for q, sometimes one period out of the nominal range
  function automatic int phi_of_q(int q, bit alias_ok);
    int phi = q - PhiHalf;
    if (alias_ok && $urandom_range(3) == 0) begin
      if (phi + PhiPeriod <= 1023) phi += PhiPeriod;
      else if (phi - PhiPeriod >= -1024) phi -= PhiPeriod;
    end
    return phi;
  endfunction

  function automatic int pick_pt(bit ties);
    if (ties) return 8 * $urandom_range(5);
    case ($urandom_range(7))
      0: return 0;
      1: return (1 << `BRM_PT_W) - 1;
      2: return $urandom_range(63);
      default: return $urandom_range((1 << `BRM_PT_W) - 1);
    endcase
  endfunction

  function automatic logic [PayloadW-1:0] make_payload(int link, geometry_e geo, int region,
                                                       bit ties);
    logic [PayloadW-1:0] payload = '0;
    int q;
    int eta;
    int phi;
    int sector = region / `BRM_N_BANDS;
    int band = region % `BRM_N_BANDS;

    case (geo)
      GEO_ONE_REGION: begin
        q = $urandom_range(SectorWidth * (sector + 1) - Halo - 1, SectorWidth * sector + Halo);
        case (band)
          0: eta = -1024 + int'($urandom_range(1024 - EtaSplit - Halo - 1));
          1: eta = -EtaSplit + Halo + int'($urandom_range(2 * (EtaSplit - Halo) - 1));
          default: eta = EtaSplit + Halo + int'($urandom_range(1023 - EtaSplit - Halo));
        endcase
        phi = phi_of_q(q, 1'b0);
      end
      GEO_BOUNDARY: begin
        q = boundary_q[$urandom_range(boundary_q.size()-1)];
        eta = boundary_eta[$urandom_range(boundary_eta.size()-1)];
        phi = phi_of_q(q, 1'b1);
      end
      // Four regions at the phi wrap, on the corner itself or inside the overlap
      GEO_CORNER: begin
        bit upper = $urandom_range(1);
        if ($urandom_range(1) == 0) begin
          q = ($urandom_range(1) == 0) ? 0 : PhiPeriod - 1;
          eta = (upper ? EtaSplit : -EtaSplit) - int'($urandom_range(1));
        end else begin
          q = ($urandom_range(1) == 0) ? int'($urandom_range(Halo - 1)) :
              PhiPeriod - 1 - int'($urandom_range(Halo - 1));
          eta = upper ? EtaSplit - Halo + int'($urandom_range(2 * Halo - 1)) :
              -EtaSplit - Halo + int'($urandom_range(2 * Halo - 1));
        end
        phi = phi_of_q(q, 1'b1);
      end
      default: begin
        q = $urandom_range(PhiPeriod - 1);
        eta = ($urandom_range(7) == 0) ? int'($urandom_range(2047)) - 1024 :
            int'($urandom_range(800)) - 400;
        phi = phi_of_q(q, 1'b1);
      end
    endcase

    payload[`BRM_OBJ_PT] = pick_pt(ties);
    payload[`BRM_OBJ_ETA] = eta[`BRM_ETA_W-1:0];
    payload[`BRM_OBJ_PHI] = phi[`BRM_PHI_W-1:0];
    if (link_type(link) == TypeCluster) begin
      payload[`BRM_OBJ_EM] = 1'($urandom_range(1));
    end else begin
      payload[`BRM_OBJ_Z0] = 10'($urandom());
      payload[`BRM_OBJ_CHARGE] = 1'($urandom_range(1));
    end
    return payload;
  endfunction

  function automatic int link_limit(int link);
    return (link_type(link) == TypeMuon) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ;
  endfunction

  // One event: every link sends its objects and then its close marker
  function automatic region_event make_event(string name, timing_e timing, geometry_e geo,
                                          int region, bit full, bit ties);
    region_event ev = new(name);
    for (int k = 0; k < NumLinks; k++) begin
      int count = full ? link_limit(k) : $urandom_range(link_limit(k));
      int t_close;
      int t;
      int slack;
      case (timing)
        TIME_EARLY: begin
          t = 1;
          t_close = count + 1;
        end
        TIME_LATE: begin
          t = EvtLast - count;
          t_close = EvtLast + $urandom_range(1);
        end
        // Latest items a receiver can send: two cycles of its own latency after the window
        TIME_RECEIVER: begin
          t = EvtLast + ReceiverLatency - count;
          t_close = Deadline + ReceiverLatency - $urandom_range(1);
        end
        default: begin
          t_close = $urandom_range(Deadline, count + 1);
          t = $urandom_range(t_close - count, 1);
        end
      endcase
      slack = t_close - t - count;
      for (int i = 0; i < count; i++) begin
        if (slack > 0 && timing == TIME_RANDOM && $urandom_range(3) == 0) begin
          int gap = $urandom_range(slack, 1);
          t += gap;
          slack -= gap;
        end
        ev.item[k][t] = ItemObject;
        ev.data[k][t] = make_payload(k, geo, region, ties);
        ev.pos[k][t] = i;
        ev.model.add(k, i, ev.data[k][t]);
        t++;
      end
      if (t > t_close) $fatal(1, "stimulus error: link %0d close at %0d after object at %0d", k,
                              t_close, t - 1);
      ev.item[k][t_close] = ItemClose;
    end
    ev.model.finish();
    return ev;
  endfunction

  // Objects of a light link, sent from t = 1. Even with every link in one
  // region this is at most 72 tracks, so every store completes long before
  // OverrunClose.
  function automatic int light_limit(int link);
    case (link_type(link))
      TypeTrack: return LightTracks;
      TypeCluster: return LightClusters;
      default: return `BRM_MAX_MU_OBJ;
    endcase
  endfunction

  // An event of light links in which the links of one type (late_kind) send
  // their close markers after the close, most of them behind more objects.
  // That type is force-closed in every region while the other two complete.
  // With late_kind at -1 every link closes on time. In one region every link
  // sends its light limit, so each store of the region truncates.
  function automatic region_event make_late_type_event(string name, int late_kind, geometry_e geo,
                                                    int region, int close_t, bit ties);
    region_event ev = new(name);
    bit first_late = 1'b1;
    int room = Period - 2 - close_t;
    for (int k = 0; k < NumLinks; k++) begin
      int kind = link_type(k);
      int early;
      int after = 0;
      int t_close;

      // The first late link sends at least one object after the close
      if (kind == late_kind) begin
        int most;
        early = light_limit(k) - first_late;
        if (geo != GEO_ONE_REGION) early = $urandom_range(early);
        most = link_limit(k) - early;
        if (most > room) most = room;
        after = $urandom_range(most, first_late);
        first_late = 1'b0;
        t_close = close_t + 1 + after + $urandom_range(room - after);
      end else begin
        early = light_limit(k);
        if (geo != GEO_ONE_REGION) early = $urandom_range(early);
        t_close = early + 1;
      end

      for (int i = 0; i < early + after; i++) begin
        int t = (i < early) ? i + 1 : close_t + 1 + i - early;
        ev.item[k][t] = ItemObject;
        ev.data[k][t] = make_payload(k, geo, region, ties);
        ev.pos[k][t] = i;
        ev.model.add(k, i, ev.data[k][t], i >= early);
      end
      ev.item[k][t_close] = ItemClose;
    end
    if (late_kind >= 0) ev.model.force_close(late_kind);
    ev.model.finish();
    return ev;
  endfunction

  function automatic int type_selections(int kind);
    case (kind)
      TypeTrack: return `BRM_CONC_TRK;
      TypeCluster: return `BRM_CONC_CLU;
      default: return `BRM_CONC_MU;
    endcase
  endfunction

  function automatic void put_object(region_event ev, int link, int t, int pos, geometry_e geo,
                                     int region, bit ties);
    ev.item[link][t] = ItemObject;
    ev.data[link][t] = make_payload(link, geo, region, ties);
    ev.pos[link][t] = pos;
    ev.model.add(link, pos, ev.data[link][t]);
  endfunction

  // Light random load on the links of the other types, closed on time
  function automatic void add_light_links(region_event ev, int kind);
    for (int k = 0; k < NumLinks; k++)
      if (link_type(k) != kind) begin
        int count = $urandom_range(2);
        for (int i = 0; i < count; i++) put_object(ev, k, i, i, GEO_RANDOM, 0, 1'b0);
        ev.item[k][count] = ItemClose;
      end
  endfunction

  // One type into one region. Each link of the type sends a few objects from
  // t = 0 and closes, except the last links of the type (as many as the
  // concentrator takes a cycle), which send one more object at t_last and
  // close gap cycles later. Those close after the event window, so that the
  // next event's first objects are already waiting when the event completes.
  function automatic region_event make_edge_event(string name, int kind, int region, int t_last,
                                               int gap, bit ties);
    region_event ev = new(name);
    int early_most = (kind == TypeCluster) ? 4 : 3;
    int links = 0;
    int index = 0;
    for (int k = 0; k < NumLinks; k++) if (link_type(k) == kind) links++;
    for (int k = 0; k < NumLinks; k++)
      if (link_type(k) == kind) begin
        int count = $urandom_range(early_most);
        for (int i = 0; i < count; i++) put_object(ev, k, i, i, GEO_ONE_REGION, region, ties);
        if (index >= links - type_selections(kind)) begin
          put_object(ev, k, t_last, count, GEO_ONE_REGION, region, ties);
          ev.item[k][t_last+gap] = ItemClose;
        end else begin
          ev.item[k][count] = ItemClose;
        end
        index++;
      end
    add_light_links(ev, kind);
    ev.model.finish();
    return ev;
  endfunction

  // total objects of one type into one region, shared by the first links of
  // the type, each sending one a cycle from t = 0
  function automatic region_event make_burst_event(string name, int kind, int region, int links,
                                                int total, bit ties);
    region_event ev = new(name);
    int index = 0;
    for (int k = 0; k < NumLinks; k++)
      if (link_type(k) == kind) begin
        int count = (index < links) ? total / links + int'(index < total % links) : 0;
        for (int i = 0; i < count; i++) put_object(ev, k, i, i, GEO_ONE_REGION, region, ties);
        ev.item[k][count] = ItemClose;
        index++;
      end
    add_light_links(ev, kind);
    ev.model.finish();
    return ev;
  endfunction

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NumLinks-1:0] s_obj_valid = '0;
  logic [NumLinks*PayloadW-1:0] s_obj_data = '0;
  logic [NumLinks*`BRM_POS_W-1:0] s_obj_pos = '0;
  logic [NumLinks-1:0] s_eoe = '0;
  logic close = 1'b0;
  logic [NumRegions-1:0] s_bank_pop = '0;
  logic rpt_valid;
  logic [NumRegions-1:0] rpt_overrun;
  logic [NumRegions*3*DropW-1:0] rpt_drops;
  logic [NumRegions*3*LateW-1:0] rpt_late_drops;
  logic [NumRegions*`BRM_CAP_TRK*RobjW-1:0] m_bank_trk;
  logic [NumRegions*`BRM_CAP_CLU*RobjW-1:0] m_bank_clu;
  logic [NumRegions*`BRM_CAP_MU*RobjW-1:0] m_bank_mu;
  logic [NumRegions*5-1:0] m_bank_trk_cnt;
  logic [NumRegions*5-1:0] m_bank_clu_cnt;
  logic [NumRegions*3-1:0] m_bank_mu_cnt;

  logic unit_done = 1'b0;
  logic load_done;

  always #1 if (!unit_done) clk = ~clk;

  // Worst-case single-region loads with every checker bound, once the unit cases are done
  tb_regionizer_load u_load (
      .start(unit_done),
      .done (load_done)
  );

  brm_regionizer u_regionizer (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_obj_valid   (s_obj_valid),
      .s_obj_data    (s_obj_data),
      .s_obj_pos     (s_obj_pos),
      .s_eoe         (s_eoe),
      .close         (close),
      .rpt_valid     (rpt_valid),
      .rpt_overrun   (rpt_overrun),
      .rpt_drops     (rpt_drops),
      .rpt_late_drops(rpt_late_drops),
      .m_bank_trk    (m_bank_trk),
      .m_bank_clu    (m_bank_clu),
      .m_bank_mu     (m_bank_mu),
      .m_bank_trk_cnt(m_bank_trk_cnt),
      .m_bank_clu_cnt(m_bank_clu_cnt),
      .m_bank_mu_cnt (m_bank_mu_cnt),
      .s_bank_pop    (s_bank_pop)
  );

  // Deepest ingress queue of each link since the last clear
  int ingress_peak[NumLinks];
  bit peak_clear = 1'b0;
  for (genvar k = 0; k < NumLinks; k++) begin : g_peak
    always @(posedge clk)
      if (peak_clear) ingress_peak[k] <= 0;
      else if (int'(u_regionizer.g_link[k].u_ingress.count_reg) > ingress_peak[k])
        ingress_peak[k] <= int'(u_regionizer.g_link[k].u_ingress.count_reg);
  end

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // Store-port watch. Each store numbers its events by completions, a close
  // names the oldest event not yet closed, and an object that arrives once
  // its event is closed is late. A bundle that comes with the completion
  // belongs to the next event.
  typedef enum int {
    EDGE_DONE_BEFORE,
    EDGE_DONE_WITH,
    EDGE_DONE_AFTER,
    EDGE_HELD_AT_FORCE,
    EDGE_NEXT_AT_ONCE,
    EDGE_BACK_TO_BACK,
    EDGE_TWO_BANKS
  } edge_hit_e;
  localparam int EdgeHitKinds = 7;

  class store_watch;
    bit recording;
    int completes;
    int closes;
    int done_at[$];
    int objects_in[$];
    int forced_close_at = -1;
    int held_event = -1;
    int last_in = -1;
    int newest_event = -1;
    bit [2:0] busy;
    bit done_last;
  endclass

  store_watch watch[NumRegions][NumTypes];
  bit watching = 1'b0;
  int watched_region;
  int watched_kind;
  region_event watched_events[$];
  int edge_hits[NumTypes][EdgeHitKinds];

  function automatic void note_hit(store_watch w, int region, int kind, edge_hit_e hit);
    if (w.recording && region == watched_region && kind == watched_kind)
      edge_hits[kind][hit]++;
  endfunction

  function automatic region_event watched_event(int region, int kind, int index);
    if (index >= watched_events.size())
      $fatal(1, "region %0d type %0d: the store saw event %0d of a list of %0d", region, kind,
             index, watched_events.size());
    return watched_events[index];
  endfunction

  task automatic note_store(int region, int kind, bit store_rst_n, logic [3:0] valid,
                            logic [4*RobjW-1:0] data, bit complete, bit close_now);
    store_watch w = watch[region][kind];
    int current;
    bit late;
    if (!store_rst_n || w == null) begin
      watch[region][kind] = new();
      watch[region][kind].recording = watching;
      return;
    end
    current = w.completes + int'(complete);
    late = w.closes + int'(close_now) > current;
    if (complete) w.done_at.push_back(cycle);
    w.busy = {w.busy[1:0], valid != '0};

    // Objects
    if (valid != '0 && !late) begin
      if (current > w.newest_event && current - 1 == w.held_event &&
          w.done_at[current-1] >= cycle - 1)
        note_hit(w, region, kind, EDGE_NEXT_AT_ONCE);
      w.last_in = cycle;
      w.newest_event = current;
      while (w.objects_in.size() <= current) w.objects_in.push_back(0);
      w.objects_in[current] += $countones(valid);
      if (w.recording) begin
        region_event ev = watched_event(region, kind, current);
        for (int j = 0; j < 4; j++)
          if (valid[j]) ev.arrived[region][kind].push_back(data[j*RobjW+:RobjW]);
      end
    end
    if (w.busy == 3'b111 && w.done_last) note_hit(w, region, kind, EDGE_BACK_TO_BACK);
    w.done_last = complete;

    // Completion after a force-close
    if (complete && w.closes == w.completes + 1 && cycle - w.forced_close_at == 1 &&
        w.objects_in.size() > w.completes && w.objects_in[w.completes] > 0)
      note_hit(w, region, kind, EDGE_DONE_AFTER);

    // Close
    if (close_now) begin
      bit forced = current <= w.closes;
      bit filled = w.objects_in.size() > w.closes && w.objects_in[w.closes] > 0;
      if (w.recording) begin
        region_event ev = watched_event(region, kind, w.closes);
        ev.store_closed[region][kind] = 1'b1;
        ev.store_forced[region][kind] = forced;
      end
      if (filled && !forced && cycle - w.done_at[w.closes] == 1)
        note_hit(w, region, kind, EDGE_DONE_BEFORE);
      if (filled && !forced && cycle == w.done_at[w.closes])
        note_hit(w, region, kind, EDGE_DONE_WITH);
      if (filled && current >= w.closes + 2) note_hit(w, region, kind, EDGE_TWO_BANKS);
      if (forced) w.forced_close_at = cycle;
      if (forced && w.last_in == cycle - 1 && w.newest_event == w.closes) begin
        note_hit(w, region, kind, EDGE_HELD_AT_FORCE);
        w.held_event = w.closes;
      end
      w.closes++;
    end
    w.completes = current;
  endtask

  for (genvar r = 0; r < NumRegions; r++) begin : g_watch
    always @(posedge clk) begin
      note_store(r, TypeTrack, u_regionizer.g_region[r].u_trk.u_store.rst_n,
                 u_regionizer.g_region[r].u_trk.u_store.s_valid,
                 u_regionizer.g_region[r].u_trk.u_store.s_data,
                 u_regionizer.g_region[r].u_trk.u_store.s_complete,
                 u_regionizer.g_region[r].u_trk.u_store.s_close);
      note_store(r, TypeCluster, u_regionizer.g_region[r].u_clu.u_store.rst_n,
                 u_regionizer.g_region[r].u_clu.u_store.s_valid,
                 u_regionizer.g_region[r].u_clu.u_store.s_data,
                 u_regionizer.g_region[r].u_clu.u_store.s_complete,
                 u_regionizer.g_region[r].u_clu.u_store.s_close);
      note_store(r, TypeMuon, u_regionizer.g_region[r].u_mu.u_store.rst_n,
                 u_regionizer.g_region[r].u_mu.u_store.s_valid,
                 u_regionizer.g_region[r].u_mu.u_store.s_data,
                 u_regionizer.g_region[r].u_mu.u_store.s_complete,
                 u_regionizer.g_region[r].u_mu.u_store.s_close);
    end
  end

  int checked_banks = 0;
  int checked_events = 0;
  int stored_objects = 0;
  int dropped_objects = 0;
  int input_objects = 0;
  int region_copies = 0;
  logic [NumRegions*3*DropW-1:0] rpt_drops_seen[4];

  // Events with exactly one type force-closed, by that type
  int late_type_events[NumTypes];
  int late_type_drops[NumTypes];
  int late_type_truncated[NumTypes];

  // Bank readout
  function automatic int bank_count(int region, int kind);
    case (kind)
      TypeTrack: return int'(m_bank_trk_cnt[5*region+:5]);
      TypeCluster: return int'(m_bank_clu_cnt[5*region+:5]);
      default: return int'(m_bank_mu_cnt[3*region+:3]);
    endcase
  endfunction

  function automatic robj_t bank_entry(int region, int kind, int index);
    case (kind)
      TypeTrack: return m_bank_trk[(`BRM_CAP_TRK*region+index)*RobjW+:RobjW];
      TypeCluster: return m_bank_clu[(`BRM_CAP_CLU*region+index)*RobjW+:RobjW];
      default: return m_bank_mu[(`BRM_CAP_MU*region+index)*RobjW+:RobjW];
    endcase
  endfunction

  function automatic string entry_text(robj_t entry);
    return $sformatf("link %0d pos %0d pt %0d core %0b payload %012h", entry[`BRM_ROBJ_LINK],
                     entry[`BRM_ROBJ_POS], entry[`BRM_OBJ_PT], entry[`BRM_ROBJ_CORE],
                     entry[`BRM_ROBJ_PAYLOAD]);
  endfunction

  // Compare one region's bank with the model, return an empty string on a match
  function automatic string check_bank(region_event ev, int region);
    for (int kind = 0; kind < NumTypes; kind++) begin
      int count = bank_count(region, kind);
      int cap = type_cap(kind);
      bit bad = (count != ev.model.kept[region][kind].size());
      for (int i = 0; i < cap; i++) begin
        robj_t expected = '0;
        if (i < ev.model.kept[region][kind].size()) expected = ev.model.kept[region][kind][i];
        if (bank_entry(region, kind, i) !== expected) bad = 1;
      end
      if (bad) begin
        string s;
        s = $sformatf("region %0d type %0d: expected %0d entries, observed count %0d", region,
                      kind, ev.model.kept[region][kind].size(), count);
        s = {s, "\n  expected:"};
        foreach (ev.model.kept[region][kind][i])
          s = {s, $sformatf("\n    %0d: %s", i, entry_text(ev.model.kept[region][kind][i]))};
        s = {s, "\n  observed:"};
        for (int i = 0; i < cap; i++)
          s = {s, $sformatf("\n    %0d: %s", i, entry_text(bank_entry(region, kind, i)))};
        s = {s, "\n  stimulus held by this region:", ev.region_stimulus(region, kind)};
        return s;
      end
    end
    return "";
  endfunction

  function automatic string check_report(region_event ev);
    string s = "";
    for (int r = 0; r < NumRegions; r++) begin
      if (rpt_overrun[r] !== ev.model.overrun[r])
        s = {s, $sformatf("\n  region %0d: overrun expected %0b observed %0b", r,
                          ev.model.overrun[r], rpt_overrun[r])};
      for (int kind = 0; kind < NumTypes; kind++) begin
        int observed = int'(rpt_drops[(3*r+kind)*DropW+:DropW]);
        if (observed != ev.model.drops[r][kind])
          s = {s, $sformatf("\n  region %0d type %0d: drops expected %0d observed %0d", r, kind,
                            ev.model.drops[r][kind], observed)};
      end
    end
    return s;
  endfunction

  // Late drops of one event, summed over its window, against the model
  function automatic string check_late(region_event ev);
    string s = "";
    for (int r = 0; r < NumRegions; r++)
      for (int kind = 0; kind < NumTypes; kind++)
        if (ev.late_seen[r][kind] != ev.model.late[r][kind])
          s = {s, $sformatf("\n  region %0d type %0d: late drops expected %0d observed %0d", r,
                            kind, ev.model.late[r][kind], ev.late_seen[r][kind])};
    return s;
  endfunction

  // Tally of an event whose report and late drops matched
  function automatic void count_late_type(region_event ev);
    int kind;
    if ($countones(ev.model.forced) != 1) return;
    kind = $clog2(ev.model.forced);
    late_type_events[kind]++;
    for (int r = 0; r < NumRegions; r++) begin
      late_type_drops[kind] += ev.late_seen[r][kind];
      late_type_truncated[kind] += ev.model.drops[r][kind];
    end
  endfunction

  // Run a list of events back to back from reset. With strict set a mismatch is fatal,
  // otherwise the run stops and reports the first one.
  task automatic run_events(input region_event events[$], input int close_t, input bit strict,
                            input int reset_event, output bit ok, output string why);
    int first_t0 = ResetCycles + 4;
    int reset_at = -1;
    int reset_end = -1;
    int late_end = close_t + 2 * SlotPeriod + 4;
    int last_cycle = first_t0 + (events.size() - 1) * Period + late_end + 1;
    bit killed[];
    killed = new[events.size()];
    ok = 1;
    why = "";
    foreach (events[e]) events[e].late_seen = '{default: 0};
    if (reset_event > 0) begin
      // The unit follows rst_n one cycle late, so the reset ends a cycle
      // before the next event and its items at t = 1 meet the first cycle
      // that the unit takes again
      reset_at = first_t0 + reset_event * Period + 45;
      reset_end = first_t0 + (reset_event + 1) * Period - 1;
      foreach (events[e]) begin
        int t0 = first_t0 + e * Period;
        killed[e] = (t0 < reset_end) && (t0 + close_t + 1 + 2 * SlotPeriod >= reset_at);
      end
    end

    for (int c = 0; c < last_cycle && ok; c++) begin
      bit in_reset;
      bit rpt_expected;
      @(negedge clk);
      in_reset = (c < ResetCycles) || (c >= reset_at && c <= reset_end && reset_at >= 0);

      // Outputs of this cycle
      rpt_expected = 0;
      if (!in_reset && c > ResetCycles) begin
        bit rpt_unknown = 0;

        // Late drops belong to the event whose report came last, up to its late_end
        if (rpt_late_drops !== '0) begin
          int since = c - first_t0 - close_t - 1;
          int e = (since >= 0) ? since / Period : -1;
          if ($isunknown(rpt_late_drops)) begin
            ok  = 0;
            why = $sformatf("rpt_late_drops unknown at cycle %0d", c);
          end else if (e < 0 || e >= events.size() || since - e * Period > late_end - close_t - 1)
          begin
            ok  = 0;
            why = $sformatf("late drops at cycle %0d, outside the window of every event", c);
          end else if (!killed[e]) begin
            for (int r = 0; r < NumRegions; r++)
              for (int kind = 0; kind < NumTypes; kind++)
                events[e].late_seen[r][kind] += int'(rpt_late_drops[(3*r+kind)*LateW+:LateW]);
          end
        end

        foreach (events[e]) begin
          int t = c - first_t0 - e * Period;
          if (t == close_t) begin
            if (killed[e]) rpt_unknown = 1;
            else rpt_expected = 1;
          end
          if (t == close_t && !killed[e] && rpt_valid !== 1'b1) begin
            ok  = 0;
            why = $sformatf("event %0d (%s): rpt_valid low at t=%0d, the cycle of the close",
                            e, events[e].label, t);
          end

          if (t == close_t + 1 && !killed[e] && ok && events[e].cut_at_store) begin
            string s = apply_cut(events[e]);
            if (s != "") begin
              ok = 0;
              why = $sformatf("event %0d (%s) at the store ports:%s", e, events[e].label, s);
            end
          end

          // Overruns and drops follow the report strobe by a cycle
          if (t == close_t + 1 && !killed[e] && ok) begin
            string s;
            rpt_drops_seen[e%4] = rpt_drops;
            s = check_report(events[e]);
            if (s != "") begin
              ok = 0;
              why = $sformatf("event %0d (%s) report at t=%0d:%s", e, events[e].label, t, s);
            end else if (strict) checked_events++;
          end

          // Banks at the pop of each region slot
          for (int j = 0; j < `BRM_N_BANDS && ok; j++)
            if (t == close_t + 1 + SlotPeriod * j && !killed[e])
              for (int r = j; r < NumRegions && ok; r += `BRM_N_BANDS) begin
                string s = check_bank(events[e], r);
                if (s != "") begin
                  ok = 0;
                  why = $sformatf("event %0d (%s) bank pop at t=%0d, %s", e, events[e].label, t, s);
                end else if (strict) begin
                  checked_banks++;
                  for (int kind = 0; kind < NumTypes; kind++) begin
                    stored_objects += bank_count(r, kind);
                    dropped_objects += int'(rpt_drops_seen[e % 4][(3*r+kind)*DropW+:DropW]);
                  end
                  if (j == `BRM_N_BANDS - 1 && r == NumRegions - 1) begin
                    input_objects += events[e].model.arrivals;
                    region_copies += events[e].model.copies;
                  end
                end
              end

          // Late drops over the window of the event
          if (t == late_end && !killed[e] && ok) begin
            string s = check_late(events[e]);
            if (s != "") begin
              ok = 0;
              why = $sformatf("event %0d (%s) late drops by t=%0d:%s", e, events[e].label, t, s);
            end else if (strict) begin
              count_late_type(events[e]);
              for (int r = 0; r < NumRegions; r++)
                for (int kind = 0; kind < NumTypes; kind++)
                  dropped_objects += events[e].late_seen[r][kind];
            end
          end
        end

        if (ok && !rpt_unknown && !rpt_expected && rpt_valid !== 1'b0) begin
          ok = 0;
          why = $sformatf("rpt_valid high at cycle %0d, outside every report cycle", c);
        end
      end
      if (!ok && strict) begin
        $display("MISMATCH at close t=%0d: %s", close_t, why);
        $fatal(1, "regionizer mismatch");
      end

      // Inputs of this cycle
      rst_n = !in_reset;
      s_obj_valid = '0;
      s_eoe = '0;
      s_obj_data = {NumLinks * PayloadW / 32 + 1{$urandom()}};
      s_obj_pos = {NumLinks * `BRM_POS_W / 32 + 1{$urandom()}};
      close = 1'b0;
      s_bank_pop = '0;
      if (!in_reset)
        foreach (events[e]) begin
          int t = c - first_t0 - e * Period;
          bit live = !(killed[e] && c >= reset_at);
          if (t >= 0 && t < Period && live)
            for (int k = 0; k < NumLinks; k++) begin
              if (events[e].item[k][t] == ItemObject) begin
                s_obj_valid[k] = 1'b1;
                s_obj_data[k*PayloadW+:PayloadW] = events[e].data[k][t];
                s_obj_pos[k*`BRM_POS_W+:`BRM_POS_W] = events[e].pos[k][t][`BRM_POS_W-1:0];
              end
              if (events[e].item[k][t] == ItemClose) s_eoe[k] = 1'b1;
            end

          // Close and bank pops come a cycle ahead of the cycle they act in
          if (t == close_t - 1 && live) close = 1'b1;
          for (int j = 0; j < `BRM_N_BANDS; j++)
            if (t == close_t + SlotPeriod * j && live)
              for (int r = j; r < NumRegions; r += `BRM_N_BANDS) s_bank_pop[r] = 1'b1;
        end
    end
  endtask

  // Model of an event from the copies that reached each store before its close
  function automatic string apply_cut(region_event ev);
    for (int r = 0; r < NumRegions; r++)
      for (int kind = 0; kind < NumTypes; kind++) begin
        string s;
        if (!ev.store_closed[r][kind])
          return $sformatf("\n  region %0d type %0d: no close seen at the store", r, kind);
        s = ev.model.keep_arrived(r, kind, ev.arrived[r][kind], ev.store_forced[r][kind]);
        if (s != "") return {"\n  ", s};
      end
    ev.model.finish();
    ev.cut_at_store = 1'b0;
    return "";
  endfunction

  // Strict run that counts the cases seen at one store. With cut set, the
  // model keeps the copies that reached each store before its close and
  // counts the others as late.
  task automatic run_watched(input region_event events[$], input int close_t, input int region,
                             input int kind, input bit cut);
    bit ok;
    string why;
    foreach (events[e]) events[e].cut_at_store = cut;
    watched_events = events;
    watched_region = region;
    watched_kind = kind;
    watching = 1'b1;
    run_events(events, close_t, 1'b1, -1, ok, why);
    watching = 1'b0;
  endtask

  // An event whose links send only their close markers
  function automatic region_event empty_event(string name);
    region_event ev = new(name);
    for (int k = 0; k < NumLinks; k++) ev.item[k][1] = ItemClose;
    ev.model.finish();
    return ev;
  endfunction

  // Overrun accounting. The close comes early, so regions are force-closed with
  // objects still on their way. Every object that a region holds must then be
  // stored, reported as dropped at a close, or counted as a late drop. Banks and
  // drops need not match the model event by event here, so only the totals per
  // region and type are compared.
  task automatic run_counted(input region_event events[$], input int close_t, output int overruns,
                             output int late);
    int first_t0 = ResetCycles + 4;
    int last_cycle = first_t0 + (events.size() - 1) * Period + close_t + 1 + 2 * SlotPeriod + 4;
    int entered[NumRegions][NumTypes];
    int kept[NumRegions][NumTypes];
    int counted[NumRegions][NumTypes];
    string s = "";
    bit report_fields = 0;
    overruns = 0;
    late = 0;
    foreach (entered[r, kind]) begin
      entered[r][kind] = 0;
      kept[r][kind] = 0;
      counted[r][kind] = 0;
      foreach (events[e]) entered[r][kind] += events[e].model.held[r][kind].size();
    end

    for (int c = 0; c < last_cycle; c++) begin
      bit in_reset;
      @(negedge clk);
      in_reset = c < ResetCycles;

      // Outputs of this cycle
      if (!in_reset && c > ResetCycles) begin
        for (int r = 0; r < NumRegions; r++)
        for (int kind = 0; kind < NumTypes; kind++) begin
          int n = int'(rpt_late_drops[(3*r+kind)*LateW+:LateW]);
          counted[r][kind] += n;
          late += n;
          if (report_fields) counted[r][kind] += int'(rpt_drops[(3*r+kind)*DropW+:DropW]);
        end
        if (report_fields) overruns += $countones(rpt_overrun);
        report_fields = rpt_valid;
        foreach (events[e]) begin
          int t = c - first_t0 - e * Period;
          for (int j = 0; j < `BRM_N_BANDS; j++)
          if (t == close_t + 1 + SlotPeriod * j)
            for (int r = j; r < NumRegions; r += `BRM_N_BANDS)
            for (int kind = 0; kind < NumTypes; kind++) kept[r][kind] += bank_count(r, kind);
        end
      end

      // Inputs of this cycle
      rst_n = !in_reset;
      s_obj_valid = '0;
      s_eoe = '0;
      s_obj_data = {NumLinks * PayloadW / 32 + 1{$urandom()}};
      s_obj_pos = {NumLinks * `BRM_POS_W / 32 + 1{$urandom()}};
      close = 1'b0;
      s_bank_pop = '0;
      if (!in_reset)
        foreach (events[e]) begin
          int t = c - first_t0 - e * Period;
          if (t >= 0 && t < Period)
            for (int k = 0; k < NumLinks; k++) begin
              if (events[e].item[k][t] == ItemObject) begin
                s_obj_valid[k] = 1'b1;
                s_obj_data[k*PayloadW+:PayloadW] = events[e].data[k][t];
                s_obj_pos[k*`BRM_POS_W+:`BRM_POS_W] = events[e].pos[k][t][`BRM_POS_W-1:0];
              end
              if (events[e].item[k][t] == ItemClose) s_eoe[k] = 1'b1;
            end
          if (t == close_t - 1) close = 1'b1;
          for (int j = 0; j < `BRM_N_BANDS; j++)
          if (t == close_t + SlotPeriod * j)
            for (int r = j; r < NumRegions; r += `BRM_N_BANDS) s_bank_pop[r] = 1'b1;
        end
    end

    foreach (entered[r, kind])
      if (kept[r][kind] + counted[r][kind] != entered[r][kind])
        s = {
          s,
          $sformatf(
              "\n  region %0d type %0d: entered %0d, kept %0d, counted %0d",
              r,
              kind,
              entered[r][kind],
              kept[r][kind],
              counted[r][kind]
          )
        };
    if (s != "") $fatal(1, "overrun accounting (close at t=%0d):%s", close_t, s);
    foreach (entered[r, kind]) begin
      stored_objects += kept[r][kind];
      dropped_objects += counted[r][kind];
      region_copies += entered[r][kind];
    end
  endtask

  // Earliest close that still completes every event of the list
  task automatic earliest_close(input string name, input region_event events[$], output int best);
    int low = Deadline + 1;
    int high = CloseTime;
    bit ok;
    string why;
    run_events(events, CloseTime, 1'b1, -1, ok, why);
    while (low < high) begin
      int mid = (low + high) / 2;
      run_events(events, mid, 1'b0, -1, ok, why);
      if (ok) high = mid;
      else low = mid + 1;
    end
    best = high;
    $display("completion %-26s earliest close with no overrun and matching banks: t=%0d", name,
             best);
  endtask

  initial begin
    region_event stream[$];
    region_event part[$];
    bit ok;
    string why;
    int worst;
    int best;
    int seed;
    worst = 0;

    // The reset copies inside the unit hold random levels until the first
    // edge, so the bound checkers stay off until the reset has reached them
    $assertoff;
    fork
      begin
        repeat (3) @(posedge clk);
        $asserton;
      end
    join_none
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    void'($urandom(seed));
    make_pools();

    // Light warm-up events
    for (int i = 0; i < 3; i++)
      stream.push_back(make_event($sformatf("warm-up %0d", i), TIME_RANDOM, GEO_RANDOM, 0, 0, 0));

    // Every object of an event in one region, full occupancy
    for (int i = 0; i < 50; i++)
      stream.push_back(make_event($sformatf("one region %0d early", i % NumRegions), TIME_EARLY,
                                  GEO_ONE_REGION, i % NumRegions, 1, i % 3 == 0));
    for (int i = 0; i < 50; i++)
      stream.push_back(make_event($sformatf("one region %0d late", (5 * i) % NumRegions),
                                  TIME_LATE, GEO_ONE_REGION, (5 * i) % NumRegions, 1, i % 3 == 1));

    // Same region in every event, so each event's drain starts behind the previous one
    for (int i = 0; i < 50; i++)
      stream.push_back(make_event("one region 7 repeated early", TIME_EARLY, GEO_ONE_REGION, 7, 1,
                                  0));
    for (int i = 0; i < 50; i++)
      stream.push_back(make_event("one region 15 repeated late", TIME_LATE, GEO_ONE_REGION, 15, 1,
                                  0));

    // Late then early into one region, so the ingress queues hold parts of two events
    for (int i = 0; i < 20; i++)
      stream.push_back(make_event("one region 10 late then early", (i % 2 == 0) ? TIME_LATE :
                                  TIME_EARLY, GEO_ONE_REGION, 10, 1, 0));

    // Region boundaries and the corner at the phi wrap
    for (int i = 0; i < 30; i++)
      stream.push_back(make_event($sformatf("boundary %0d", i), timing_e'(i % 3), GEO_BOUNDARY, 0,
                                  i % 2 == 0, i % 4 < 2));

    for (int i = 0; i < 20; i++)
      stream.push_back(make_event($sformatf("corner %0d", i), timing_e'(i % 3), GEO_CORNER, 0,
                                  1, i % 2 == 0));

    // Random events, full occupancy first
    for (int i = 0; i < 80; i++)
      stream.push_back(make_event($sformatf("random full %0d", i), timing_e'(i % 3), GEO_RANDOM, 0,
                                  1, i % 5 == 0));
    for (int i = 0; i < 40; i++)
      stream.push_back(make_event($sformatf("random partial %0d", i), TIME_RANDOM, GEO_RANDOM, 0, 0,
                                  i % 5 == 0));

    run_events(stream, CloseTime, 1'b1, -1, ok, why);
    $display("main stream: %0d events passed", stream.size());

    // Datapath reset in mid-traffic, then resync at the next event, which
    // sends its first objects in the first cycle that the unit takes again
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event($sformatf("reset stream %0d", i), (i == 4) ? TIME_EARLY :
                                timing_e'(i % 3), GEO_RANDOM, 0, 1, 0));
    run_events(part, CloseTime, 1'b1, 3, ok, why);
    $display("reset in mid-traffic: stream after reset passed");

    // Overrun: far more objects than a region takes before an early close. Each
    // overloaded event is followed by empty ones, which drain the late objects
    // and flush the closed banks before the run ends.
    begin
      int overruns;
      int late;
      part.delete();
      for (int i = 0; i < 6; i++) begin
        part.push_back(make_event(
                       $sformatf(
                           "overrun one region %0d", 4 * i + 1
                       ),
                       (i % 2 == 0) ? TIME_EARLY : TIME_LATE,
                       GEO_ONE_REGION,
                       4 * i + 1,
                       1,
                       i % 3 == 0
                       ));
        part.push_back(empty_event("empty after overrun"));
        if (i % 2 == 0)
          part.push_back(make_event("random full after overrun", TIME_RANDOM, GEO_RANDOM, 0, 1, 0));
        part.push_back(empty_event("empty after overrun"));
      end
      for (int i = 0; i < 3; i++) part.push_back(empty_event("empty flush"));
      run_counted(part, OverrunClose, overruns, late);
      if (overruns == 0 || late == 0)
        $fatal(
            1,
            "overrun case produced %0d overruns and %0d late drops, expected some of each",
            overruns,
            late
        );
      $display("overrun: %0d force-closed regions, %0d late drops, every object kept or counted",
               overruns, late);
    end

    // One type late in each event, in turn, with the close at OverrunClose.
    // Every fourth late event follows another one directly, and a light event
    // on time separates the others.
    part.delete();
    for (int i = 0; i < LateTypeEvents; i++) begin
      int kind;
      geometry_e geo;
      int region;
      kind = i % NumTypes;
      geo = geometry_e'((i / NumTypes) % 4);
      region = (7 * i) % NumRegions;
      part.push_back(make_late_type_event($sformatf("type %0d late, %s, region %0d", kind,
                                                    geo.name(), region), kind, geo, region,
                                          OverrunClose, i % 2 == 1));
      if (i % 4 != 2)
        part.push_back(make_late_type_event("light on time", -1, GEO_RANDOM, 0, OverrunClose,
                                            1'b0));
    end
    run_events(part, OverrunClose, 1'b1, -1, ok, why);
    for (int kind = 0; kind < NumTypes; kind++) begin
      $display("type %0d late: %0d events, %0d late drops, %0d truncated in force-closed stores",
               kind, late_type_events[kind], late_type_drops[kind], late_type_truncated[kind]);
      if (late_type_events[kind] == 0 || late_type_drops[kind] == 0 ||
          late_type_truncated[kind] == 0)
        $fatal(1, "type %0d late: a case was never hit", kind);
    end

    // Close edge, per type. The last objects reach their store around the
    // close, so the close is swept from before they arrive to after the
    // completion, starting from the earliest close that completes every event.
    edge_hits = '{default: 0};
    for (int kind = 0; kind < NumTypes; kind++)
      for (int gap = 1; gap <= 3; gap += 2) begin
        int region;
        string label;
        region = (7 * kind + 4 * gap) % NumRegions;
        label = $sformatf("close edge type %0d gap %0d", kind, gap);
        part.delete();
        for (int i = 0; i < EdgeEvents; i++)
          part.push_back(make_edge_event(label, kind, region, Period - 1 - gap, gap, i % 2));
        earliest_close(label, part, best);
        for (int close_t = best - gap - 3; close_t <= best + 1; close_t++) begin
          part.delete();
          for (int i = 0; i < EdgeEvents; i++)
            part.push_back(make_edge_event(label, kind, region, Period - 1 - gap, gap, i % 2));
          run_watched(part, close_t, region, kind, 1'b1);
        end
      end
    for (int kind = 0; kind < NumTypes; kind++) begin
      $display("close edge type %0d: completions before, with and after the close %0d %0d %0d",
               kind, edge_hits[kind][EDGE_DONE_BEFORE], edge_hits[kind][EDGE_DONE_WITH],
               edge_hits[kind][EDGE_DONE_AFTER]);
      $display("close edge type %0d: force-closed holding the cycle before %0d, next at once %0d",
               kind, edge_hits[kind][EDGE_HELD_AT_FORCE], edge_hits[kind][EDGE_NEXT_AT_ONCE]);
      for (int hit = EDGE_DONE_BEFORE; hit <= EDGE_NEXT_AT_ONCE; hit++)
        if (edge_hits[kind][hit] == 0) begin
          edge_hit_e missed = edge_hit_e'(hit);
          $fatal(1, "close edge type %0d: %s never hit", kind, missed.name());
        end
    end

    // Back to back into one region with objects in every cycle, up to and past
    // the cap. Each event completes before the close of the one ahead of it,
    // which then finds the second bank full. A full track region drains for a
    // whole period, so the next event's objects follow its completion at once.
    edge_hits = '{default: 0};
    for (int kind = 0; kind < NumTypes; kind++) begin
      int cap;
      int links;
      int sizes[4];
      int region;
      int most;
      cap = type_cap(kind);
      links = type_selections(kind);
      most = (kind == TypeMuon) ? `BRM_MAX_MU_OBJ : `BRM_MAX_OBJ;
      sizes = '{cap - 1, cap, cap + 1, links * most};
      region = 5 + 6 * kind;
      part.delete();
      for (int i = 0; i < 9; i++)
        if (kind == TypeTrack && i % 3 == 0)
          part.push_back(make_burst_event("back to back, full track region", kind, region,
                                          `BRM_N_TRK_LINKS, `BRM_N_TRK_LINKS * `BRM_MAX_OBJ, 0));
        else
          part.push_back(make_burst_event($sformatf("back to back type %0d, %0d objects", kind,
                                                    sizes[i%4]), kind, region, links,
                                          sizes[i%4], i % 2));
      run_watched(part, CloseTime, region, kind, 1'b0);
    end
    for (int kind = 0; kind < NumTypes; kind++) begin
      $display("back to back type %0d: closes with the second bank full %0d, busy completions %0d",
               kind, edge_hits[kind][EDGE_TWO_BANKS], edge_hits[kind][EDGE_BACK_TO_BACK]);
      if (edge_hits[kind][EDGE_TWO_BANKS] == 0 ||
          (kind == TypeTrack && edge_hits[kind][EDGE_BACK_TO_BACK] == 0))
        $fatal(1, "back to back type %0d: a case was never hit", kind);
    end

    // Completion: sweep the close earlier until some region is not complete
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep one region early", TIME_EARLY, GEO_ONE_REGION, 3 * i % 18, 1,
                                0));
    earliest_close("one region, early", part, best);
    if (best > worst) worst = best;
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep one region late", TIME_LATE, GEO_ONE_REGION, 3 * i % 18 + 1,
                                1, 0));
    earliest_close("one region, late", part, best);
    if (best > worst) worst = best;
    part.delete();
    for (int i = 0; i < 16; i++)
      part.push_back(make_event("sweep one region repeated late", TIME_LATE, GEO_ONE_REGION, 4, 1,
                                0));
    earliest_close("one region repeated, late", part, best);
    if (best > worst) worst = best;
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep one region receiver", TIME_RECEIVER, GEO_ONE_REGION,
                                3 * i % 18 + 2, 1, 0));
    earliest_close("one region, receiver timing", part, best);
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep random full late", TIME_LATE, GEO_RANDOM, 0, 1, 0));
    earliest_close("random full, late", part, best);
    if (best > worst) worst = best;
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep corner late", TIME_LATE, GEO_CORNER, 0, 1, 1));
    earliest_close("corner, late", part, best);
    if (best > worst) worst = best;
    part.delete();
    for (int i = 0; i < 8; i++)
      part.push_back(make_event("sweep boundary late", TIME_LATE, GEO_BOUNDARY, 0, 1, 1));
    earliest_close("boundary, late", part, best);
    if (best > worst) worst = best;

    // Receiver timing, then early events into the same region. Each full event
    // takes the region a whole period to drain, so the early ones keep waiting
    // behind the late start of the first and back up into the ingress queues.
    part.delete();
    for (int i = 0; i < 12; i++)
      part.push_back(make_event("one region 13 receiver then early", (i % 6 == 0) ?
                                TIME_RECEIVER : TIME_EARLY, GEO_ONE_REGION, 13, 1, 0));
    @(negedge clk) peak_clear = 1'b1;
    @(negedge clk) peak_clear = 1'b0;
    run_events(part, CloseTime, 1'b1, -1, ok, why);
    begin
      int deepest = 0;
      foreach (ingress_peak[k]) if (ingress_peak[k] > deepest) deepest = ingress_peak[k];
      $display("receiver then early: %0d events passed, deepest ingress queue %0d", part.size(),
               deepest);
    end

    $display("seed %0d", seed);
    $display("checked events: objects in %0d, region copies %0d, stored %0d, dropped %0d",
             input_objects, region_copies, stored_objects, dropped_objects);
    if (stored_objects + dropped_objects != region_copies)
      $fatal(1, "stored plus dropped %0d differs from region copies %0d",
             stored_objects + dropped_objects, region_copies);
    unit_done = 1'b1;
    wait (load_done);
    $display("TEST PASSED %0d events, %0d banks checked, latest close needed t=%0d (schedule %0d)",
             checked_events, checked_banks, worst, CloseTime);
    $finish;
  end

endmodule
`default_nettype wire
