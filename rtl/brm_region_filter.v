`include "brm_defs.vh"

// Region mask and core region of one object. We fold phi into 0 to 1439, and
// each sector holds the objects inside its span widened by the halo, so the
// first and last sectors reach across the phi wrap. The eta bands are widened
// the same way, and the core region is the one whose unwidened span holds the
// object.
module brm_region_filter (
    input  wire signed [    `BRM_ETA_W-1:0] s_eta,
    input  wire signed [    `BRM_PHI_W-1:0] s_phi,
    output wire        [`BRM_N_REGIONS-1:0] m_mask,
    output wire        [               4:0] m_core
);

  localparam integer NSEC = `BRM_N_SECTORS;
  localparam integer NBAND = `BRM_N_BANDS;
  localparam integer PERIOD = `BRM_PHI_PERIOD;
  localparam integer SECTOR = `BRM_SECTOR_W;
  localparam integer HALO = `BRM_HALO;
  localparam integer SPLIT = `BRM_ETA_SPLIT;
  localparam integer Q_W = 12;

  // phi folded into 0 to 1439
  localparam signed [Q_W-1:0] HALF_Q = `BRM_PHI_HALF;
  localparam signed [Q_W-1:0] PERIOD_Q = `BRM_PHI_PERIOD;

  wire signed [Q_W-1:0] shifted = $signed({s_phi[`BRM_PHI_W-1], s_phi}) + HALF_Q;
  reg         [Q_W-1:0] q;

  always @* begin
    if (shifted[Q_W-1]) q = $unsigned(shifted + PERIOD_Q);
    else if (shifted >= PERIOD_Q) q = $unsigned(shifted - PERIOD_Q);
    else q = $unsigned(shifted);
  end

  // Sectors
  wire [NSEC-1:0] sector_hold;
  wire [NSEC-1:0] sector_core;

  genvar k;
  generate
    for (k = 0; k < NSEC; k = k + 1) begin : g_sector
      localparam integer LO_RAW = SECTOR * k - HALO;
      localparam integer HI_RAW = SECTOR * (k + 1) + HALO;
      localparam integer LO = (LO_RAW < 0) ? LO_RAW + PERIOD : LO_RAW;
      localparam integer HI = (HI_RAW > PERIOD) ? HI_RAW - PERIOD : HI_RAW;
      localparam integer CORE_LO_RAW = SECTOR * k;
      localparam integer CORE_HI_RAW = SECTOR * (k + 1);
      localparam [Q_W-1:0] LO_Q = LO[Q_W-1:0];
      localparam [Q_W-1:0] HI_Q = HI[Q_W-1:0];
      localparam [Q_W-1:0] CORE_LO = CORE_LO_RAW[Q_W-1:0];
      localparam [Q_W-1:0] CORE_HI = CORE_HI_RAW[Q_W-1:0];

      if (LO < HI) begin : g_plain
        assign sector_hold[k] = (q >= LO_Q) && (q < HI_Q);
      end else begin : g_wrap
        assign sector_hold[k] = (q >= LO_Q) || (q < HI_Q);
      end
      if (k == 0) begin : g_first
        assign sector_core[k] = q < CORE_HI;
      end else begin : g_other
        assign sector_core[k] = (q >= CORE_LO) && (q < CORE_HI);
      end
    end
  endgenerate

  // Bands
  localparam integer LOW_CORE_RAW = -SPLIT;
  localparam integer LOW_HOLD_RAW = HALO - SPLIT;
  localparam integer HIGH_HOLD_RAW = SPLIT - HALO;
  localparam integer MID_LOW_RAW = -SPLIT - HALO;
  localparam integer MID_HIGH_RAW = SPLIT + HALO;
  localparam signed [`BRM_ETA_W-1:0] LOW_CORE = $signed(LOW_CORE_RAW[`BRM_ETA_W-1:0]);
  localparam signed [`BRM_ETA_W-1:0] HIGH_CORE = $signed(SPLIT[`BRM_ETA_W-1:0]);
  localparam signed [`BRM_ETA_W-1:0] LOW_HOLD = $signed(LOW_HOLD_RAW[`BRM_ETA_W-1:0]);
  localparam signed [`BRM_ETA_W-1:0] HIGH_HOLD = $signed(HIGH_HOLD_RAW[`BRM_ETA_W-1:0]);
  localparam signed [`BRM_ETA_W-1:0] MID_LOW_HOLD = $signed(MID_LOW_RAW[`BRM_ETA_W-1:0]);
  localparam signed [`BRM_ETA_W-1:0] MID_HIGH_HOLD = $signed(MID_HIGH_RAW[`BRM_ETA_W-1:0]);

  wire [NBAND-1:0] band_hold;
  wire [NBAND-1:0] band_core;

  assign band_hold[0] = s_eta < LOW_HOLD;
  assign band_hold[1] = (s_eta >= MID_LOW_HOLD) && (s_eta < MID_HIGH_HOLD);
  assign band_hold[2] = s_eta >= HIGH_HOLD;
  assign band_core[0] = s_eta < LOW_CORE;
  assign band_core[1] = (s_eta >= LOW_CORE) && (s_eta < HIGH_CORE);
  assign band_core[2] = s_eta >= HIGH_CORE;

  // Regions
  reg     [`BRM_N_REGIONS-1:0] mask;
  reg     [               4:0] core;
  integer                      sec;
  integer                      band;
  reg     [               4:0] region;

  always @* begin
    mask   = {`BRM_N_REGIONS{1'b0}};
    core   = 5'd0;
    region = 5'd0;
    for (sec = 0; sec < NSEC; sec = sec + 1) begin
      for (band = 0; band < NBAND; band = band + 1) begin
        mask[NBAND*sec+band] = sector_hold[sec] & band_hold[band];
        if (sector_core[sec] && band_core[band]) core = core | region;
        region = region + 5'd1;
      end
    end
  end

  assign m_mask = mask;
  assign m_core = core;

endmodule
