# Jet cone at 12 candidates in three regions of four, with four jet steps
# The steps task cuts the cone test of every lane to a free input, because its
# properties hold whichever candidates join, and gives pT four bits through a
# predefined BRM_DEFS_VH. The cone tasks keep the arithmetic and full widths,
# one task per watched candidate, because with the candidate left free the
# solver did not finish the induction step in five minutes.
[tasks]
steps
cone0
cone1
cone2
cone3
cone4
cone5
cone6
cone7
cone8
cone9
cone10
cone11

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
steps: read_slang -I . -D BRM_DEFS_VH -D BRM_ID_W=32 -D BRM_ETA_W=11 -D BRM_PHI_W=11 -D BRM_FLAG_ERROR=0 -D BRM_JET_FLAGS_W=10 -D BRM_JET_INDEX_W=4 -D BRM_JET_CONE_W=16 -D BRM_JET_DIST_MAX=255 -D BRM_JET_CAND_PT_W=4 -D BRM_JET_CFG_W=20 -D BRM_JET_CFG_SEED=3:0 -D BRM_JET_CFG_CONE=19:4 --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G CONE=0 brm_jet_cone.v brm_jet_cone_formal.sv
cone0: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=0 brm_jet_cone.v brm_jet_cone_formal.sv
cone1: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=1 brm_jet_cone.v brm_jet_cone_formal.sv
cone2: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=2 brm_jet_cone.v brm_jet_cone_formal.sv
cone3: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=3 brm_jet_cone.v brm_jet_cone_formal.sv
cone4: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=4 brm_jet_cone.v brm_jet_cone_formal.sv
cone5: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=5 brm_jet_cone.v brm_jet_cone_formal.sv
cone6: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=6 brm_jet_cone.v brm_jet_cone_formal.sv
cone7: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=7 brm_jet_cone.v brm_jet_cone_formal.sv
cone8: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=8 brm_jet_cone.v brm_jet_cone_formal.sv
cone9: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=9 brm_jet_cone.v brm_jet_cone_formal.sv
cone10: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=10 brm_jet_cone.v brm_jet_cone_formal.sv
cone11: read_slang -I . --top brm_jet_cone_formal -G N_CAND=12 -G REGION_SIZE=4 -G N_JETS=4 -G STEPS=0 -G WATCH=11 brm_jet_cone.v brm_jet_cone_formal.sv
prep -top brm_jet_cone_formal
steps: flatten
steps: cutpoint w:*.in_cone

[files]
../../rtl/brm_defs.vh
../../rtl/brm_jet_cone.v
brm_jet_cone_formal.sv
