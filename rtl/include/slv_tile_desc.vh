// every module includes the whole set and uses a subset
/* verilator lint_off UNUSEDPARAM */
// tile descriptor, built by the ingest and carried with every tile
localparam SLV_TD_ALLOC_LSB = 0;
localparam SLV_TD_RNTI_LSB = SLV_TD_ALLOC_LSB + SLV_ALLOC_W;
localparam SLV_TD_LAYERS_LSB = SLV_TD_RNTI_LSB + SLV_RNTI_W;
localparam SLV_TD_MOD_LSB = SLV_TD_LAYERS_LSB + SLV_LAYERS_W;
localparam SLV_TD_SCALE_LSB = SLV_TD_MOD_LSB + SLV_MOD_W;
localparam SLV_TD_NREC_LSB = SLV_TD_SCALE_LSB + SLV_SCALE_W;
localparam SLV_TD_VMASK_LSB = SLV_TD_NREC_LSB + SLV_NREC_W;
localparam SLV_TD_FIRST_LSB = SLV_TD_VMASK_LSB + SLV_TILE_VEC;
localparam SLV_TD_LAST_LSB = SLV_TD_FIRST_LSB + 1;
localparam SLV_TD_SLOT_LSB = SLV_TD_LAST_LSB + 1;
localparam SLV_TD_SYM_LSB = SLV_TD_SLOT_LSB + SLV_SLOT_W;
localparam SLV_TD_TIME_LSB = SLV_TD_SYM_LSB + SLV_SYM_W;
localparam SLV_TD_ERASE_LSB = SLV_TD_TIME_LSB + SLV_TIME_W;
localparam SLV_TD_DEADLINE_LSB = SLV_TD_ERASE_LSB + 1;
localparam SLV_TD_TILE_LSB = SLV_TD_DEADLINE_LSB + SLV_DEADLINE_W;
localparam SLV_TD_CYCLE_W = 32;
localparam SLV_TD_CYCLE_LSB = SLV_TD_TILE_LSB + SLV_TILE_W;
localparam SLV_TD_IRC_LSB = SLV_TD_CYCLE_LSB + SLV_TD_CYCLE_W;
localparam SLV_TD_WEXP_LSB = SLV_TD_IRC_LSB + 1;
localparam SLV_TD_W = SLV_TD_WEXP_LSB + SLV_WEXP_W;
/* verilator lint_on UNUSEDPARAM */
