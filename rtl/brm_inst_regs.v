`include "brm_defs.vh"

// Per-instance configuration and counters. Register-bus writes land in the
// shadow registers, and a commit copies the shadow into the active bank of the
// other parity once the previous epoch has drained, then flips cfg_epoch. The
// banks and the epoch belong to neither reset alone, so the datapath keeps its
// configuration through rst_n and through presetn.
module brm_inst_regs (
    input  wire                                    clk,
    input  wire                                    rst_n,
    input  wire                                    presetn,
    input  wire                                    cfg_rst_n,
    input  wire                                    s_reg_wr,
    input  wire                                    s_reg_rd,
    /* verilator lint_off UNUSEDSIGNAL */
    // Word addresses only, and no field reaches above bit 19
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
    input  wire                                    ev_event,
    input  wire                                    ev_flagged,
    input  wire                                    ev_overrun,
    input  wire                                    ev_link_valid,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_crc,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_framing,
    input  wire [                `BRM_N_LINKS-1:0] ev_link_id,
    input  wire                                    ev_drops_valid,
    input  wire [`BRM_N_REGIONS*3*`BRM_DROP_W-1:0] ev_drops
);

  localparam CONE_W = `BRM_CONE_W;
  localparam EP_W = 16;
  localparam RES_W = (`BRM_CFG_W - `BRM_CFG_RES_LSB) / `BRM_N_RES;
  localparam N_LINK_CNT = 3 * `BRM_N_LINKS;
  localparam N_DROP_CNT = 3 * `BRM_N_REGIONS;
  localparam [5:0] LINK_WORDS = N_LINK_CNT;
  localparam [5:0] DROP_WORDS = N_DROP_CNT;
  localparam [7:0] RES_STEP = RES_W[7:0];
  localparam DRAIN_W = $clog2(`BRM_COMMIT_DRAIN);

  // Two copies are at least BRM_COMMIT_DRAIN cycles apart. The counter is
  // loaded in the copy cycle, hence the minus one.
  localparam [DRAIN_W-1:0] DRAIN_LOAD = `BRM_COMMIT_DRAIN - 1;

  // Address map, byte address bits 11:8 select the group
  localparam [3:0] GROUP_CONFIG = 4'h1;
  localparam [3:0] GROUP_MAIN = 4'h8;
  localparam [3:0] GROUP_LINK = 4'h9;
  localparam [3:0] GROUP_DROP = 4'hA;

  localparam [5:0] WORD_LINK_CONE = 6'h00;
  localparam [5:0] WORD_MUON_CONE = 6'h01;
  localparam [5:0] WORD_EP_WINDOW = 6'h02;
  localparam [5:0] WORD_RES_THR = 6'h10;

  localparam [5:0] WORD_EVENTS = 6'h00;
  localparam [5:0] WORD_FLAGGED = 6'h01;
  localparam [5:0] WORD_OVERRUNS = 6'h02;
  localparam [5:0] WORD_STATUS = 6'h03;

  localparam STATUS_W = 2;

  wire [       3:0] addr_group;
  wire [       5:0] addr_word;
  wire              config_wr;

  // Write mask over the widest field
  wire [CONE_W-1:0] byte_mask;

  genvar mask_bit;
  generate
    for (mask_bit = 0; mask_bit < CONE_W; mask_bit = mask_bit + 1) begin : g_mask
      assign byte_mask[mask_bit] = s_reg_strb[mask_bit/8];
    end
  endgenerate

  assign addr_group = s_reg_addr[11:8];
  assign addr_word  = s_reg_addr[7:2];
  assign config_wr  = s_reg_wr && (addr_group == GROUP_CONFIG);

  // Defaults, also loaded into both banks under cfg_rst_n
  wire [`BRM_CFG_W-1:0] config_default;

  assign config_default[`BRM_CFG_LINK_CONE] = `BRM_DEF_LINK_CONE;
  assign config_default[`BRM_CFG_MUON_CONE] = `BRM_DEF_MUON_CONE;
  assign config_default[`BRM_CFG_EP_MIN] = `BRM_DEF_EP_MIN;
  assign config_default[`BRM_CFG_EP_MAX] = `BRM_DEF_EP_MAX;

  // Shadow registers
  reg  [          CONE_W-1:0] link_cone_reg;
  reg  [          CONE_W-1:0] muon_cone_reg;
  reg  [            EP_W-1:0] ep_window_reg;
  reg  [RES_W*`BRM_N_RES-1:0] res_thr_reg;
  wire [      `BRM_CFG_W-1:0] shadow;
  wire [                31:0] link_cone_word;
  wire [                31:0] muon_cone_word;
  wire [                31:0] ep_window_word;
  wire [          CONE_W-1:0] link_cone_merged;
  wire [          CONE_W-1:0] muon_cone_merged;
  wire [            EP_W-1:0] ep_window_merged;

  assign link_cone_word = {{(32 - CONE_W) {1'b0}}, link_cone_reg};
  assign muon_cone_word = {{(32 - CONE_W) {1'b0}}, muon_cone_reg};
  assign ep_window_word = {{(32 - EP_W) {1'b0}}, ep_window_reg};
  assign link_cone_merged = (link_cone_reg & ~byte_mask[CONE_W-1:0]) |
      (s_reg_wdata[CONE_W-1:0] & byte_mask[CONE_W-1:0]);
  assign muon_cone_merged = (muon_cone_reg & ~byte_mask[CONE_W-1:0]) |
      (s_reg_wdata[CONE_W-1:0] & byte_mask[CONE_W-1:0]);
  assign ep_window_merged = (ep_window_reg & ~byte_mask[EP_W-1:0]) |
      (s_reg_wdata[EP_W-1:0] & byte_mask[EP_W-1:0]);

  always @(posedge clk) begin
    if (!presetn) begin
      link_cone_reg <= config_default[`BRM_CFG_LINK_CONE];
      muon_cone_reg <= config_default[`BRM_CFG_MUON_CONE];
      ep_window_reg <= {config_default[`BRM_CFG_EP_MAX], config_default[`BRM_CFG_EP_MIN]};
    end else if (config_wr) begin
      if (addr_word == WORD_LINK_CONE) begin
        link_cone_reg <= link_cone_merged;
      end
      if (addr_word == WORD_MUON_CONE) begin
        muon_cone_reg <= muon_cone_merged;
      end
      if (addr_word == WORD_EP_WINDOW) begin
        ep_window_reg <= ep_window_merged;
      end
    end
  end

  genvar res;
  generate
    for (res = 0; res < `BRM_N_RES; res = res + 1) begin : g_res_thr
      localparam [RES_W-1:0] RES_DEFAULT = 8 + 4 * res;
      localparam RES_LSB = `BRM_CFG_RES_LSB + RES_W * res;
      localparam [5:0] RES_WORD = WORD_RES_THR + res;

      wire [RES_W-1:0] res_merged;

      assign res_merged = (res_thr_reg[RES_W*res+:RES_W] & ~byte_mask[RES_W-1:0]) |
          (s_reg_wdata[RES_W-1:0] & byte_mask[RES_W-1:0]);

      assign config_default[RES_LSB+:RES_W] = RES_DEFAULT;

      always @(posedge clk) begin
        if (!presetn) begin
          res_thr_reg[RES_W*res+:RES_W] <= RES_DEFAULT;
        end else if (config_wr && (addr_word == RES_WORD)) begin
          res_thr_reg[RES_W*res+:RES_W] <= res_merged;
        end
      end
    end
  endgenerate

  assign shadow[`BRM_CFG_LINK_CONE] = link_cone_reg;
  assign shadow[`BRM_CFG_MUON_CONE] = muon_cone_reg;
  assign shadow[`BRM_CFG_EP_MIN] = ep_window_reg[7:0];
  assign shadow[`BRM_CFG_EP_MAX] = ep_window_reg[15:8];
  assign shadow[`BRM_CFG_W-1:`BRM_CFG_RES_LSB] = res_thr_reg;

  // Commit
  reg                   drain_reg;
  reg  [   DRAIN_W-1:0] drain_count_reg;
  reg                   ack_reg;
  reg                   epoch_reg;
  reg  [`BRM_CFG_W-1:0] bank0_reg;
  reg  [`BRM_CFG_W-1:0] bank1_reg;
  wire                  copy;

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
      bank0_reg <= config_default;
      bank1_reg <= config_default;
    end else if (copy) begin
      if (epoch_reg) begin
        bank0_reg <= shadow;
      end else begin
        bank1_reg <= shadow;
      end
    end
  end

  assign m_commit_ack = ack_reg && cfg_commit_req;
  assign cfg_epoch    = epoch_reg;
  assign cfg_bank0    = bank0_reg;
  assign cfg_bank1    = bank1_reg;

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
            .rst_n(rst_n),
            .clear(cnt_clear),
            .add  (ev_link_valid && link_errors[kind]),
            .count(link_count[32*(3*link+kind)+:32])
        );
      end
    end
  endgenerate

  genvar drop;
  generate
    for (drop = 0; drop < N_DROP_CNT; drop = drop + 1) begin : g_drop
      wire [`BRM_DROP_W-1:0] drop_add;

      assign drop_add = ev_drops_valid ? ev_drops[`BRM_DROP_W*drop+:`BRM_DROP_W] :
          {`BRM_DROP_W{1'b0}};

      brm_counter #(
          .ADD_W(`BRM_DROP_W)
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .clear(cnt_clear),
          .add  (drop_add),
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

  always @(*) begin
    config_rdata = 32'd0;
    if (addr_word == WORD_LINK_CONE) begin
      config_rdata = link_cone_word;
    end else if (addr_word == WORD_MUON_CONE) begin
      config_rdata = muon_cone_word;
    end else if (addr_word == WORD_EP_WINDOW) begin
      config_rdata = ep_window_word;
    end else if (addr_word[5:4] == WORD_RES_THR[5:4]) begin
      config_rdata = {{(32 - RES_W) {1'b0}}, res_thr_reg[addr_word[3:0]*RES_STEP+:RES_W]};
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
      GROUP_CONFIG: rdata_next = config_rdata;
      GROUP_MAIN:   rdata_next = main_rdata;
      GROUP_LINK:   rdata_next = link_rdata;
      GROUP_DROP:   rdata_next = drop_rdata;
      default:      rdata_next = 32'd0;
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
