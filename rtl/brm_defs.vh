// Broome-PFC shared definitions
`ifndef BRM_DEFS_VH
`define BRM_DEFS_VH

// Instance sizes
`define BRM_N_TRK_LINKS     12
`define BRM_N_CLU_LINKS     6
`define BRM_N_MU_LINKS      2
`define BRM_N_OBJ_LINKS     20
`define BRM_VTX_LINK        20
`define BRM_N_LINKS         21
`define BRM_N_LANES         6
`define BRM_N_INST          6
`define BRM_N_SLOTS         6
`define BRM_N_STREAMS       6
`define BRM_N_PIPES         6
`define BRM_N_REGIONS       18
`define BRM_N_SECTORS       6
`define BRM_N_BANDS         3

// Link limits and region caps
`define BRM_MAX_OBJ         20
`define BRM_MAX_MU_OBJ      8
`define BRM_CAP_TRK         24
`define BRM_CAP_CLU         16
`define BRM_CAP_MU          4
`define BRM_CONC_TRK        4
`define BRM_CONC_CLU        4
`define BRM_CONC_MU         2

// Regionizer storage
`define BRM_XP_DEPTH        4
`define BRM_INGRESS_DEPTH   42
`define BRM_INGRESS_MU_DEPTH 18
`define BRM_STORE_BANKS     3
`define BRM_DROP_W          9
`define BRM_LATE_W          3

// Widths
`define BRM_DATA_W          64
`define BRM_ID_W            32
`define BRM_SLOT_W          3
`define BRM_OFFSET_W        3
`define BRM_PT_W            14
`define BRM_ETA_W           11
`define BRM_PHI_W           11
`define BRM_Z0_W            10
`define BRM_LPHI_W          10
`define BRM_WPT_W           20
`define BRM_WEIGHT_W        10
`define BRM_TYPE_W          3
`define BRM_POS_W           5
`define BRM_LINK_W          5
`define BRM_KEY_W           10
`define BRM_PAYLOAD_W       47
`define BRM_ROBJ_W          58
`define BRM_CTX_W           3
`define BRM_N_CTX           8
`define BRM_TUSER_W         48
`define BRM_FLAGS_W         16
`define BRM_DIST2_W         23
`define BRM_CONE_W          20
`define BRM_REG_ADDR_W      12

// Link word markers
`define BRM_HDR_MARKER      8'hA5
`define BRM_TRL_MARKER      8'h5A
`define BRM_CRC32_POLY      32'h04C1_1DB7
`define BRM_CRC32_INIT      32'hFFFF_FFFF
`define BRM_CRC8_POLY       8'h07
`define BRM_CRC8_INIT       8'h00

// Header word fields
`define BRM_HDR_ID          31:0
`define BRM_HDR_SLOT        50:48
`define BRM_HDR_MARK        63:56

// Trailer word fields
`define BRM_TRL_CRC         31:0
`define BRM_TRL_MARK        63:56

// Object word fields, common to every object type
`define BRM_OBJ_PT          13:0
`define BRM_OBJ_ETA         24:14
`define BRM_OBJ_PHI         35:25
`define BRM_OBJ_Z0          45:36
`define BRM_OBJ_EM          36
`define BRM_OBJ_CHARGE      46
`define BRM_OBJ_PAYLOAD     46:0

// Vertex word fields
`define BRM_VTX_Z0          9:0
`define BRM_VTX_VALID       10
`define BRM_VTX_ID          23:16
`define BRM_VTX_CRC_COVER   55:0
`define BRM_VTX_CRC         63:56

// Regionized object: payload, tie-break key and core bit
`define BRM_ROBJ_PAYLOAD    46:0
`define BRM_ROBJ_POS        51:47
`define BRM_ROBJ_LINK       56:52
`define BRM_ROBJ_KEY        56:47
`define BRM_ROBJ_CORE       57

// Geometry in units of pi/720
`define BRM_PHI_PERIOD      1440
`define BRM_PHI_HALF        720
`define BRM_SECTOR_W        240
`define BRM_HALO            57
`define BRM_ETA_SPLIT       184

// Candidate types
`define BRM_TYPE_NULL       3'd0
`define BRM_TYPE_CHARGED    3'd1
`define BRM_TYPE_ELECTRON   3'd2
`define BRM_TYPE_MUON       3'd3
`define BRM_TYPE_NEUTRAL    3'd4
`define BRM_TYPE_PHOTON     3'd5

// Candidate record between particle-flow builder, weight stage and sorter
`define BRM_CAND_W          63
`define BRM_CAND_VALID      0
`define BRM_CAND_TYPE       3:1
`define BRM_CAND_PT         17:4
`define BRM_CAND_ETA        28:18
`define BRM_CAND_PHI        39:29
`define BRM_CAND_LPHI       49:40
`define BRM_CAND_CHARGE     50
`define BRM_CAND_Z0         60:51
`define BRM_CAND_CORE       61
`define BRM_CAND_PRIMARY    62
`define BRM_N_CAND          40
`define BRM_N_OUT_CAND      16

// Weighted candidate record: candidate, weight and weighted pT
`define BRM_WCAND_W         93
`define BRM_WCAND_CAND      62:0
`define BRM_WCAND_WEIGHT    72:63
`define BRM_WCAND_WPT       92:73
`define BRM_WEIGHT_ONE      10'd512

// Output candidate word
`define BRM_OUT_WPT         19:0
`define BRM_OUT_ETA         30:20
`define BRM_OUT_PHI         41:31
`define BRM_OUT_TYPE        44:42
`define BRM_OUT_CHARGE      45
`define BRM_OUT_Z0W         55:46

// Event flags, carried in TUSER above the event id
`define BRM_FLAG_ERROR      0
`define BRM_FLAG_CRC        1
`define BRM_FLAG_FRAMING    2
`define BRM_FLAG_ID         3
`define BRM_FLAG_VERTEX     4
`define BRM_FLAG_OVERRUN    5
`define BRM_FLAG_SUBST      6
`define BRM_FLAG_TRUNC      7
`define BRM_FLAG_PLAYBACK   8
`define BRM_FLAG_EPOCH      9
`define BRM_TUSER_ID        31:0
`define BRM_TUSER_FLAGS     47:32

// Configuration bank layout
`define BRM_CFG_LINK_CONE   19:0
`define BRM_CFG_MUON_CONE   39:20
`define BRM_CFG_EP_MIN      47:40
`define BRM_CFG_EP_MAX      55:48
`define BRM_CFG_RES_LSB     56
`define BRM_N_RES           16
`define BRM_CFG_DZ_LSB      280
`define BRM_N_DZ            4
`define BRM_DZ_W            10
`define BRM_CFG_PU_R0       339:320
`define BRM_CFG_PU_RMIN     359:340
`define BRM_CFG_ALPHA0_LSB  360
`define BRM_CFG_WT_LSB      420
`define BRM_CFG_JET_SEED    1975:1956
`define BRM_CFG_JET_CONE    1991:1976
`define BRM_CFG_JET_LSB     1956
`define BRM_CFG_W           1992

// Vertex association and pile-up weights
`define BRM_DZ_BIN_STEP     184
`define BRM_ALPHA_W         20
`define BRM_PU_WT_W         16
`define BRM_PU_WT_N         32
`define BRM_PU_WT_ONE       16'd32768
`define BRM_PU_SUM_W        48

// Configuration defaults
`define BRM_DEF_LINK_CONE   20'd529
`define BRM_DEF_MUON_CONE   20'd2116
`define BRM_DEF_EP_MIN      8'h08
`define BRM_DEF_EP_MAX      8'h20
`define BRM_DEF_DZ0         10'd12
`define BRM_DEF_DZ1         10'd14
`define BRM_DEF_DZ2         10'd16
`define BRM_DEF_DZ3         10'd20
`define BRM_DEF_PU_R0       20'd4728
`define BRM_DEF_PU_RMIN     20'd5
`define BRM_DEF_JET_SEED    20'd1280
`define BRM_DEF_JET_CONE    16'd8403

// Latency split, chip ports to instance and back
`define BRM_LATENCY         300
`define BRM_D_IN            3
`define BRM_D_OUT           2
`define BRM_L_INST          295

// Event schedule, instance-relative cycles from the event's grid point.
// Region slot j adds 20 x j to every stage time from LOAD on.
`define BRM_EVENT_PERIOD    60
`define BRM_HDR_WINDOW      8
`define BRM_EVT_WINDOW      32
`define BRM_T_DEADLINE      32
`define BRM_T_FLAGS         36
`define BRM_T_CLOSE         88
`define BRM_T_REPORT        89
`define BRM_SLOT_PERIOD     20
`define BRM_T_LOAD          89
`define BRM_L_LOAD          4
`define BRM_L_LINK          24
`define BRM_L_PF            20
`define BRM_L_WEIGHT        32
`define BRM_L_SORT          20
`define BRM_T_LINK          93
`define BRM_T_PF            117
`define BRM_T_WEIGHT        137
`define BRM_T_SORT          169
`define BRM_T_PACK          189
`define BRM_T_OUT_FIRST     248
`define BRM_T_OUT_LAST      295
`define BRM_OUT_BEATS       48
`define BRM_OUT_RING        4

// Jet finder. A jet lane reads the 288 candidates of one output lane, six
// streams of 48 beats, as 18 regions of 16 candidates each.
`define BRM_JET_N           16
`define BRM_JET_BEATS       48
`define BRM_JET_N_CAND      288
`define BRM_JET_REGION_SIZE 16
`define BRM_JET_N_REGIONS   18
`define BRM_JET_INDEX_W     4
`define BRM_JET_CAND_PT_W   20
`define BRM_JET_SEED_W      20
`define BRM_JET_CONE_W      16
`define BRM_JET_DIST_MAX    255
`define BRM_JET_DIST_W      9
`define BRM_JET_PT_SUM_W    29
`define BRM_JET_MOM_W       38
`define BRM_JET_COUNT_W     9
`define BRM_JET_RECIP_BITS  9
`define BRM_JET_RECIP_W     19
`define BRM_JET_PT_SHIFT    6
`define BRM_JET_PT_W        16

// Jet configuration as exported by an instance: {JET_CONE, JET_SEED}
`define BRM_JET_CFG_W       36
`define BRM_JET_CFG_SEED    19:0
`define BRM_JET_CFG_CONE    35:20

// Jet word
`define BRM_JET_WPT         15:0
`define BRM_JET_WETA        26:16
`define BRM_JET_WPHI        37:27
`define BRM_JET_WCOUNT      46:38
`define BRM_JET_WSAT        47

// Jet TUSER flag above the candidate flags, bit 42 of TUSER
`define BRM_FLAG_JET_OVERFLOW 10
`define BRM_JET_FLAGS_W     10

// Jet schedule, cycles from the cycle in which candidate beat 0 of the event
// is at the jet lane's input (the chip's output ports)
`define BRM_JET_T_OUT_FIRST 172
`define BRM_JET_T_OUT_LAST  187
`define BRM_JET_LATENCY     440

// Tau builder. The tau cone of an object lane reads the capture bank half
// at a time, candidates 0 to 143 and then 144 to 287.
`define BRM_TAU_N           8
`define BRM_TAU_STEP_W      3
`define BRM_TAU_HALF        144
`define BRM_TAU_STEP_CYCLES 6
`define BRM_TAU_SUM_W       29
`define BRM_TAU_COUNT_W     9
`define BRM_TAU_CHARGE_W    10

// Tau configuration as exported by an instance:
// {TAU_ISO_REL, TAU_STRIP_PHI, TAU_STRIP_ETA, TAU_ISO, TAU_SIGNAL, TAU_SEED}
`define BRM_TAU_CFG_W       76
`define BRM_TAU_CFG_SEED    19:0
`define BRM_TAU_CFG_SIGNAL  35:20
`define BRM_TAU_CFG_ISO     51:36
`define BRM_TAU_CFG_STRIP_ETA 59:52
`define BRM_TAU_CFG_STRIP_PHI 67:60
`define BRM_TAU_CFG_ISO_REL 75:68
`define BRM_TAU_SEED_W      20
`define BRM_TAU_CONE_W      16
`define BRM_TAU_STRIP_W     8
`define BRM_TAU_ISO_REL_W   8

// Tau configuration defaults
`define BRM_TAU_SEED_DEFAULT      20'd1280
`define BRM_TAU_SIGNAL_DEFAULT    16'd525
`define BRM_TAU_ISO_DEFAULT       16'd8403
`define BRM_TAU_STRIP_ETA_DEFAULT 8'd5
`define BRM_TAU_STRIP_PHI_DEFAULT 8'd22
`define BRM_TAU_ISO_REL_DEFAULT   8'd64

// Tau word
`define BRM_TAU_WPT         15:0
`define BRM_TAU_WETA        26:16
`define BRM_TAU_WPHI        37:27
`define BRM_TAU_WMODE       40:38
`define BRM_TAU_WPRONGS     44:41
`define BRM_TAU_WCHARGE     48:45
`define BRM_TAU_WISO        61:49
`define BRM_TAU_WISOLATED   62
`define BRM_TAU_WSAT        63
`define BRM_TAU_PT_W        16
`define BRM_TAU_PRONGS_W    4
`define BRM_TAU_WCHARGE_W   4
`define BRM_TAU_ISO_W       13
`define BRM_TAU_PT_SHIFT    6

// Decay modes
`define BRM_TAU_MODE_OTHER       3'd0
`define BRM_TAU_MODE_ONE         3'd1
`define BRM_TAU_MODE_ONE_PI0     3'd2
`define BRM_TAU_MODE_TWO         3'd3
`define BRM_TAU_MODE_THREE       3'd4
`define BRM_TAU_MODE_THREE_PI0   3'd5

// Tau TUSER flag above the candidate flags, bit 42 of TUSER
`define BRM_FLAG_TAU_OVERFLOW 10

// Tau schedule, cycles from the cycle in which candidate beat 0 of the event
// is at the object lane's input. The cone starts with the jet cone.
`define BRM_TAU_T_START     49
`define BRM_TAU_T_STEP0     51
`define BRM_TAU_T_LAST_READ 98
`define BRM_TAU_T_RECORD    108
`define BRM_TAU_T_OUT_FIRST 110
`define BRM_TAU_T_OUT_LAST  117
`define BRM_TAU_LATENCY     370

// Commit drain, cycles an event of the old epoch can stay in flight
`define BRM_COMMIT_DRAIN    304

`endif
