`include "brm_defs.vh"
`include "brm_pu_tables.vh"

// Per-instance configuration and counters. Register-bus writes land in the
// shadow registers, and a commit copies the shadow into the active bank of the
// other parity once the previous epoch has drained, then flips cfg_epoch. The
// banks and the epoch belong to neither reset alone, so the datapath keeps its
// configuration through rst_n and through presetn.
module brm_inst_regs (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    link_rst_n,
    input  wire                                    presetn,
    input  wire                                    cfg_rst_n,
    input  wire                                    s_reg_wr,
    input  wire                                    s_reg_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // Word addresses only
    input  wire [             `BRM_REG_ADDR_W-1:0] s_reg_addr,
    input  wire [                            31:0] s_reg_wdata,
    input  wire [                             3:0] s_reg_strb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                            31:0] m_reg_rdata,
    output wire                                    m_reg_ready,
    input  wire                                    cfg_commit_req,
    output wire                                    m_commit_ack,
    input  wire                                    cnt_clear,
    output wire                                    cfg_epoch,
    output wire [                  `BRM_CFG_W-1:0] cfg_bank0,
    output wire [                  `BRM_CFG_W-1:0] cfg_bank1,
    output wire [              `BRM_JET_CFG_W-1:0] cfg_jet0,
    output wire [              `BRM_JET_CFG_W-1:0] cfg_jet1,
    output wire [              `BRM_TAU_CFG_W-1:0] cfg_tau0,
    output wire [              `BRM_TAU_CFG_W-1:0] cfg_tau1,
    input  wire                                    ev_event,
    input  wire                                    ev_flagged,
    input  wire                                    ev_overrun,
    input  wire                                    ev_link_valid,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_crc,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_framing,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_id,
    input  wire                                    ev_drops_valid,
    input  wire [`BRM_N_REGIONS*3*`BRM_DROP_W-1:0] ev_drops,
    input  wire [`BRM_N_REGIONS*3*`BRM_LATE_W-1:0] ev_late_drops
);

  localparam CFG_W = `BRM_CFG_W;
  localparam TAU_CFG_W = `BRM_TAU_CFG_W;
  localparam FIELD_MAX_W = 32;
  localparam RES_W = (`BRM_CFG_DZ_LSB - `BRM_CFG_RES_LSB) / `BRM_N_RES;
  localparam N_ALPHA = `BRM_N_BANDS;
  localparam N_WEIGHT = `BRM_N_BANDS * `BRM_PU_WT_N;
  localparam N_LINK_CNT = 3 * `BRM_N_LINKS;
  localparam N_DROP_CNT = 3 * `BRM_N_REGIONS;
  localparam [5:0] LINK_WORDS = N_LINK_CNT;
  localparam [5:0] DROP_WORDS = N_DROP_CNT;
  localparam DRAIN_W = $clog2(`BRM_COMMIT_DRAIN);

  // The tau fields sit above the datapath bank in the layout that the
  // instance exports. TAU_CONE and TAU_STRIP hold two adjacent bank fields
  // each and are written as one field of the table.
  localparam SHADOW_W = CFG_W + TAU_CFG_W;
  localparam TAU_SEED_LSB = CFG_W;
  localparam TAU_CONE_LSB = TAU_SEED_LSB + `BRM_TAU_SEED_W;
  localparam TAU_STRIP_LSB = TAU_CONE_LSB + 2 * `BRM_TAU_CONE_W;
  localparam TAU_ISO_REL_LSB = TAU_STRIP_LSB + 2 * `BRM_TAU_STRIP_W;

  // Two copies are at least BRM_COMMIT_DRAIN cycles apart. The counter is
  // loaded in the copy cycle, hence the minus one.
  localparam [DRAIN_W-1:0] DRAIN_LOAD = `BRM_COMMIT_DRAIN - 1;

  // Address map, byte address bits 11:8 select the group
  localparam [3:0] GROUP_CONFIG = 4'h1;
  localparam [3:0] GROUP_WEIGHT0 = 4'h2;
  localparam [3:0] GROUP_WEIGHT1 = 4'h3;
  localparam [3:0] GROUP_MAIN = 4'h8;
  localparam [3:0] GROUP_LINK = 4'h9;
  localparam [3:0] GROUP_DROP = 4'hA;

  localparam [5:0] WORD_EVENTS = 6'h00;
  localparam [5:0] WORD_FLAGGED = 6'h01;
  localparam [5:0] WORD_OVERRUNS = 6'h02;
  localparam [5:0] WORD_STATUS = 6'h03;

  localparam STATUS_W = 2;

  // Configuration fields, numbered by kind
  localparam FIELD_DZ = 3;
  localparam FIELD_R0 = FIELD_DZ + `BRM_N_DZ;
  localparam FIELD_RMIN = FIELD_R0 + 1;
  localparam FIELD_ALPHA = FIELD_RMIN + 1;
  localparam FIELD_RES = FIELD_ALPHA + N_ALPHA;
  localparam FIELD_WEIGHT = FIELD_RES + `BRM_N_RES;
  localparam FIELD_JET_SEED = FIELD_WEIGHT + N_WEIGHT;
  localparam FIELD_JET_CONE = FIELD_JET_SEED + 1;
  localparam FIELD_TAU_SEED = FIELD_JET_CONE + 1;
  localparam FIELD_TAU_CONE = FIELD_TAU_SEED + 1;
  localparam FIELD_TAU_STRIP = FIELD_TAU_CONE + 1;
  localparam FIELD_TAU_ISO_REL = FIELD_TAU_STRIP + 1;
  localparam N_FIELDS = FIELD_TAU_ISO_REL + 1;

  // Word address of the first register of each kind
  localparam integer WORD_LINK_CONE = 32'sh100 / 4;
  localparam integer WORD_DZ_CUT = 32'sh110 / 4;
  localparam integer WORD_PU_R0 = 32'sh120 / 4;
  localparam integer WORD_PU_RMIN = 32'sh124 / 4;
  localparam integer WORD_PU_ALPHA0 = 32'sh130 / 4;
  localparam integer WORD_RES_THR = 32'sh140 / 4;
  localparam integer WORD_PU_WEIGHT = 32'sh200 / 4;
  localparam integer WORD_JET_SEED = 32'sh180 / 4;
  localparam integer WORD_JET_CONE = 32'sh184 / 4;
  localparam integer WORD_TAU_SEED = 32'sh188 / 4;
  localparam integer WORD_TAU_CONE = 32'sh18C / 4;
  localparam integer WORD_TAU_STRIP = 32'sh190 / 4;
  localparam integer WORD_TAU_ISO_REL = 32'sh194 / 4;

  // Field table: bank position, width and word address of field f
  function integer field_lsb;
    input integer f;
    begin
      if (f < FIELD_DZ) field_lsb = `BRM_CONE_W * f;
      else if (f < FIELD_R0) field_lsb = `BRM_CFG_DZ_LSB + `BRM_DZ_W * (f - FIELD_DZ);
      else if (f == FIELD_R0) field_lsb = `BRM_CFG_DZ_LSB + `BRM_DZ_W * `BRM_N_DZ;
      else if (f == FIELD_RMIN) field_lsb = `BRM_CFG_DZ_LSB + `BRM_DZ_W * `BRM_N_DZ + `BRM_CONE_W;
      else if (f < FIELD_RES) field_lsb = `BRM_CFG_ALPHA0_LSB + `BRM_ALPHA_W * (f - FIELD_ALPHA);
      else if (f < FIELD_WEIGHT) field_lsb = `BRM_CFG_RES_LSB + RES_W * (f - FIELD_RES);
      else if (f < FIELD_JET_SEED) field_lsb = `BRM_CFG_WT_LSB + `BRM_PU_WT_W * (f - FIELD_WEIGHT);
      else if (f == FIELD_JET_SEED) field_lsb = `BRM_CFG_JET_LSB;
      else if (f == FIELD_JET_CONE) field_lsb = `BRM_CFG_JET_LSB + `BRM_JET_SEED_W;
      else if (f == FIELD_TAU_SEED) field_lsb = TAU_SEED_LSB;
      else if (f == FIELD_TAU_CONE) field_lsb = TAU_CONE_LSB;
      else if (f == FIELD_TAU_STRIP) field_lsb = TAU_STRIP_LSB;
      else field_lsb = TAU_ISO_REL_LSB;
    end
  endfunction

  function integer field_width;
    input integer f;
    begin
      if (f < FIELD_DZ - 1) field_width = `BRM_CONE_W;
      else if (f < FIELD_DZ) field_width = 16;
      else if (f < FIELD_R0) field_width = `BRM_DZ_W;
      else if (f < FIELD_ALPHA) field_width = `BRM_CONE_W;
      else if (f < FIELD_RES) field_width = `BRM_ALPHA_W;
      else if (f < FIELD_WEIGHT) field_width = RES_W;
      else if (f < FIELD_JET_SEED) field_width = `BRM_PU_WT_W;
      else if (f == FIELD_JET_SEED) field_width = `BRM_JET_SEED_W;
      else if (f == FIELD_JET_CONE) field_width = `BRM_JET_CONE_W;
      else if (f == FIELD_TAU_SEED) field_width = `BRM_TAU_SEED_W;
      else if (f == FIELD_TAU_CONE) field_width = 2 * `BRM_TAU_CONE_W;
      else if (f == FIELD_TAU_STRIP) field_width = 2 * `BRM_TAU_STRIP_W;
      else field_width = `BRM_TAU_ISO_REL_W;
    end
  endfunction

  function integer field_word;
    input integer f;
    begin
      if (f < FIELD_DZ) field_word = WORD_LINK_CONE + f;
      else if (f < FIELD_R0) field_word = WORD_DZ_CUT + f - FIELD_DZ;
      else if (f == FIELD_R0) field_word = WORD_PU_R0;
      else if (f == FIELD_RMIN) field_word = WORD_PU_RMIN;
      else if (f < FIELD_RES) field_word = WORD_PU_ALPHA0 + f - FIELD_ALPHA;
      else if (f < FIELD_WEIGHT) field_word = WORD_RES_THR + f - FIELD_RES;
      else if (f < FIELD_JET_SEED) field_word = WORD_PU_WEIGHT + f - FIELD_WEIGHT;
      else if (f == FIELD_JET_SEED) field_word = WORD_JET_SEED;
      else if (f == FIELD_JET_CONE) field_word = WORD_JET_CONE;
      else if (f == FIELD_TAU_SEED) field_word = WORD_TAU_SEED;
      else if (f == FIELD_TAU_CONE) field_word = WORD_TAU_CONE;
      else if (f == FIELD_TAU_STRIP) field_word = WORD_TAU_STRIP;
      else field_word = WORD_TAU_ISO_REL;
    end
  endfunction

  wire [            3:0] addr_group;
  wire [            5:0] addr_word;
  wire [            9:0] word_addr;

  // Write mask over the widest field
  wire [FIELD_MAX_W-1:0] byte_mask;

  genvar mask_bit;
  generate
    for (mask_bit = 0; mask_bit < FIELD_MAX_W; mask_bit = mask_bit + 1) begin : g_mask
      assign byte_mask[mask_bit] = s_reg_strb[mask_bit/8];
    end
  endgenerate

  assign addr_group = s_reg_addr[11:8];
  assign addr_word  = s_reg_addr[7:2];
  assign word_addr  = s_reg_addr[11:2];

  // Defaults, also loaded into both banks under cfg_rst_n
  wire [CFG_W-1:0] config_default;

  assign config_default[`BRM_CFG_LINK_CONE] = `BRM_DEF_LINK_CONE;
  assign config_default[`BRM_CFG_MUON_CONE] = `BRM_DEF_MUON_CONE;
  assign config_default[`BRM_CFG_EP_MIN] = `BRM_DEF_EP_MIN;
  assign config_default[`BRM_CFG_EP_MAX] = `BRM_DEF_EP_MAX;
  assign config_default[`BRM_CFG_DZ_LSB+:`BRM_N_DZ*`BRM_DZ_W] = {
    `BRM_DEF_DZ3, `BRM_DEF_DZ2, `BRM_DEF_DZ1, `BRM_DEF_DZ0
  };
  assign config_default[`BRM_CFG_PU_R0] = `BRM_DEF_PU_R0;
  assign config_default[`BRM_CFG_PU_RMIN] = `BRM_DEF_PU_RMIN;
  assign config_default[`BRM_CFG_ALPHA0_LSB+:N_ALPHA*`BRM_ALPHA_W] = `BRM_DEF_PU_ALPHA0;
  assign config_default[`BRM_CFG_WT_LSB+:N_WEIGHT*`BRM_PU_WT_W] = `BRM_DEF_PU_WEIGHT;
  assign config_default[`BRM_CFG_JET_SEED] = `BRM_DEF_JET_SEED;
  assign config_default[`BRM_CFG_JET_CONE] = `BRM_DEF_JET_CONE;

  genvar res;
  generate
    for (res = 0; res < `BRM_N_RES; res = res + 1) begin : g_res_default
      localparam [RES_W-1:0] RES_DEFAULT = 8 + 4 * res;
      assign config_default[`BRM_CFG_RES_LSB+RES_W*res+:RES_W] = RES_DEFAULT;
    end
  endgenerate

  wire [TAU_CFG_W-1:0] tau_default;
  wire [ SHADOW_W-1:0] shadow_default;

  assign tau_default[`BRM_TAU_CFG_SEED] = `BRM_TAU_SEED_DEFAULT;
  assign tau_default[`BRM_TAU_CFG_SIGNAL] = `BRM_TAU_SIGNAL_DEFAULT;
  assign tau_default[`BRM_TAU_CFG_ISO] = `BRM_TAU_ISO_DEFAULT;
  assign tau_default[`BRM_TAU_CFG_STRIP_ETA] = `BRM_TAU_STRIP_ETA_DEFAULT;
  assign tau_default[`BRM_TAU_CFG_STRIP_PHI] = `BRM_TAU_STRIP_PHI_DEFAULT;
  assign tau_default[`BRM_TAU_CFG_ISO_REL] = `BRM_TAU_ISO_REL_DEFAULT;
  assign shadow_default = {tau_default, config_default};

  // Shadow registers, one per field
  reg  [   SHADOW_W-1:0] shadow_reg;
  wire [32*N_FIELDS-1:0] field_rdata;

  genvar field;
  generate
    for (field = 0; field < N_FIELDS; field = field + 1) begin : g_field
      localparam LSB = field_lsb(field);
      localparam WIDTH = field_width(field);
      localparam integer WORD_INT = field_word(field);
      localparam [9:0] WORD = WORD_INT[9:0];

      wire             hit;
      wire [WIDTH-1:0] merged;

      assign hit = (word_addr == WORD);
      assign merged = (shadow_reg[LSB+:WIDTH] & ~byte_mask[WIDTH-1:0]) |
          (s_reg_wdata[WIDTH-1:0] & byte_mask[WIDTH-1:0]);

      always @(posedge clk) begin
        if (!presetn) begin
          shadow_reg[LSB+:WIDTH] <= shadow_default[LSB+:WIDTH];
        end else if (s_reg_wr && hit) begin
          shadow_reg[LSB+:WIDTH] <= merged;
        end
      end

      if (WIDTH < 32) begin : g_pad
        assign field_rdata[32*field+:32] = hit ? {{(32 - WIDTH) {1'b0}}, shadow_reg[LSB+:WIDTH]} :
            32'd0;
      end else begin : g_full
        assign field_rdata[32*field+:32] = hit ? shadow_reg[LSB+:WIDTH] : 32'd0;
      end
    end
  endgenerate

  // Commit
  reg                 drain_reg;
  reg  [ DRAIN_W-1:0] drain_count_reg;
  reg                 ack_reg;
  reg                 epoch_reg;
  reg  [SHADOW_W-1:0] bank0_reg;
  reg  [SHADOW_W-1:0] bank1_reg;
  wire                copy;

  assign copy = presetn && cfg_commit_req && !ack_reg && !drain_reg;

  // The drain counter is datapath state, so rst_n clears it and an instance in
  // reset acknowledges a commit at once.
  always @(posedge clk) begin
    if (!rst_n) begin
      drain_count_reg <= {DRAIN_W{1'b0}};
      drain_reg <= 1'b0;
    end else if (copy) begin
      drain_count_reg <= DRAIN_LOAD;
      drain_reg <= 1'b1;
    end else if (drain_reg) begin
      drain_count_reg <= drain_count_reg - 1'b1;
      drain_reg <= (drain_count_reg != 1);
    end
  end

  always @(posedge clk) begin
    if (!presetn) begin
      ack_reg <= 1'b0;
    end else if (!cfg_commit_req) begin
      ack_reg <= 1'b0;
    end else if (copy) begin
      ack_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!cfg_rst_n) begin
      epoch_reg <= 1'b0;
    end else if (copy) begin
      epoch_reg <= !epoch_reg;
    end
  end

  // Active banks, data registers loaded by cfg_rst_n or a copy only. They take
  // the defaults rather than the shadow, which still holds old values in the
  // first cycle of the reset.
  always @(posedge clk) begin
    if (!cfg_rst_n) begin
      bank0_reg <= shadow_default;
      bank1_reg <= shadow_default;
    end else if (copy) begin
      if (epoch_reg) begin
        bank0_reg <= shadow_reg;
      end else begin
        bank1_reg <= shadow_reg;
      end
    end
  end

  assign m_commit_ack = ack_reg && cfg_commit_req;
  assign cfg_epoch    = epoch_reg;
  assign cfg_bank0    = bank0_reg[CFG_W-1:0];
  assign cfg_bank1    = bank1_reg[CFG_W-1:0];
  assign cfg_jet0     = {bank0_reg[`BRM_CFG_JET_CONE], bank0_reg[`BRM_CFG_JET_SEED]};
  assign cfg_jet1     = {bank1_reg[`BRM_CFG_JET_CONE], bank1_reg[`BRM_CFG_JET_SEED]};
  assign cfg_tau0     = bank0_reg[CFG_W+:TAU_CFG_W];
  assign cfg_tau1     = bank1_reg[CFG_W+:TAU_CFG_W];

  // Counters
  wire [             31:0] events_count;
  wire [             31:0] flagged_count;
  wire [             31:0] overruns_count;
  wire [32*N_LINK_CNT-1:0] link_count;
  wire [32*N_DROP_CNT-1:0] drop_count;

  brm_counter #(
      .ADD_W(1)
  ) u_events (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear),
      .add  (ev_event),
      .count(events_count)
  );

  brm_counter #(
      .ADD_W(1)
  ) u_flagged (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear),
      .add  (ev_flagged),
      .count(flagged_count)
  );

  brm_counter #(
      .ADD_W(1)
  ) u_overruns (
      .clk  (clk),
      .rst_n(rst_n),
      .clear(cnt_clear),
      .add  (ev_overrun),
      .count(overruns_count)
  );

  // The 63 link counters take a second copy of the datapath reset, which
  // splits the reset load of the counters about in half.
  genvar link;
  generate
    for (link = 0; link < `BRM_N_LINKS; link = link + 1) begin : g_link
      wire [2:0] link_errors;

      assign link_errors = {ev_link_id[link], ev_link_framing[link], ev_link_crc[link]};

      genvar kind;
      for (kind = 0; kind < 3; kind = kind + 1) begin : g_kind
        brm_counter #(
            .ADD_W(1)
        ) u_count (
            .clk  (clk),
            .rst_n(link_rst_n),
            .clear(cnt_clear),
            .add  (ev_link_valid && link_errors[kind]),
            .count(link_count[32*(3*link+kind)+:32])
        );
      end
    end
  endgenerate

  // Drops reported at a close and late drops can meet, so both are added
  genvar drop;
  generate
    for (drop = 0; drop < N_DROP_CNT; drop = drop + 1) begin : g_drop
      wire [`BRM_DROP_W-1:0] drop_add;
      wire [  `BRM_DROP_W:0] drop_sum;

      assign drop_add = ev_drops_valid ? ev_drops[`BRM_DROP_W*drop+:`BRM_DROP_W] :
          {`BRM_DROP_W{1'b0}};
      assign drop_sum = {1'b0, drop_add} +
          {{(`BRM_DROP_W + 1 - `BRM_LATE_W) {1'b0}}, ev_late_drops[`BRM_LATE_W*drop+:`BRM_LATE_W]};

      brm_counter #(
          .ADD_W(`BRM_DROP_W + 1)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(cnt_clear),
          .add  (drop_sum),
          .count(drop_count[32*drop+:32])
      );
    end
  endgenerate

  // Read mux, registered
  reg  [31:0] config_rdata;
  reg  [31:0] main_rdata;
  reg  [31:0] link_rdata;
  reg  [31:0] drop_rdata;
  reg  [31:0] rdata_next;
  reg  [31:0] rdata_reg;
  wire [31:0] status_word;

  assign status_word = {{(32 - STATUS_W) {1'b0}}, cfg_commit_req && !ack_reg, epoch_reg};

  always @(*) begin : config_read
    integer f;
    config_rdata = 32'd0;
    for (f = 0; f < N_FIELDS; f = f + 1) begin
      config_rdata = config_rdata | field_rdata[32*f+:32];
    end
  end

  always @(*) begin
    case (addr_word)
      WORD_EVENTS:   main_rdata = events_count;
      WORD_FLAGGED:  main_rdata = flagged_count;
      WORD_OVERRUNS: main_rdata = overruns_count;
      WORD_STATUS:   main_rdata = status_word;
      default:       main_rdata = 32'd0;
    endcase
  end

  always @(*) begin
    link_rdata = 32'd0;
    if (addr_word < LINK_WORDS) begin
      link_rdata = link_count[32*addr_word+:32];
    end
  end

  always @(*) begin
    drop_rdata = 32'd0;
    if (addr_word < DROP_WORDS) begin
      drop_rdata = drop_count[32*addr_word+:32];
    end
  end

  always @(*) begin
    case (addr_group)
      GROUP_CONFIG:  rdata_next = config_rdata;
      GROUP_WEIGHT0: rdata_next = config_rdata;
      GROUP_WEIGHT1: rdata_next = config_rdata;
      GROUP_MAIN:    rdata_next = main_rdata;
      GROUP_LINK:    rdata_next = link_rdata;
      GROUP_DROP:    rdata_next = drop_rdata;
      default:       rdata_next = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (s_reg_rd) begin
      rdata_reg <= rdata_next;
    end
  end

  // Every access is answered in the next cycle. Configuration reads must
  // complete during rst_n, so the answer belongs to the APB reset.
  reg ready_reg;

  always @(posedge clk) begin
    if (!presetn) begin
      ready_reg <= 1'b0;
    end else begin
      ready_reg <= s_reg_rd || s_reg_wr;
    end
  end

  assign m_reg_rdata = rdata_reg;
  assign m_reg_ready = ready_reg;

endmodule
