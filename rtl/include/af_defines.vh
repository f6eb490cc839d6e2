// Anoa-IFU shared definitions

`ifndef AF_DEFINES_VH
`define AF_DEFINES_VH

// Address widths
`define AF_PC_W 39
`define AF_PA_W 40
`define AF_PPN_W 28
`define AF_VPN_W 27
`define AF_LINE_W 34
`define AF_OFF_W 4
`define AF_BLOCK_BITS 256
`define AF_BLOCK_HW 16

// Privilege levels
`define AF_PRIV_W 2
`define AF_PRIV_U 2'd0
`define AF_PRIV_S 2'd1
`define AF_PRIV_M 2'd3

// Fetch target queue
`define AF_FTQ_DEPTH 32
`define AF_FTQ_IDX_W 5
`define AF_FTQ_PTR_W 6
`define AF_UPDQ_DEPTH 40
`define AF_UPDQ_CNT_W 6
`define AF_HIST_W 64
`define AF_RAS_CKPT_W 19
`define AF_META_W 32

// Exit kinds
`define AF_KIND_W 3
`define AF_KIND_NONE 3'd0
`define AF_KIND_COND 3'd1
`define AF_KIND_JUMP 3'd2
`define AF_KIND_CALL 3'd3
`define AF_KIND_RET 3'd4
`define AF_KIND_IND 3'd5

// Commit flush kinds
`define AF_FLUSH_W 2
`define AF_FLUSH_TRAP 2'd0
`define AF_FLUSH_FENCEI 2'd1
`define AF_FLUSH_XLATE 2'd2

// Fetch fault tags
`define AF_FAULT_W 2
`define AF_FAULT_NONE 2'd0
`define AF_FAULT_PAGE 2'd2
`define AF_FAULT_ACCESS 2'd3

// Micro-op exception tags
`define AF_EXC_W 2
`define AF_EXC_NONE 2'd0
`define AF_EXC_ILLEGAL 2'd1
`define AF_EXC_PAGE 2'd2
`define AF_EXC_ACCESS 2'd3

// ITLB response status
`define AF_ITLB_W 2
`define AF_ITLB_HIT 2'd0
`define AF_ITLB_MISS 2'd1
`define AF_ITLB_PAGE 2'd2
`define AF_ITLB_ACCESS 2'd3

// Functional unit classes
`define AF_FU_W 4
`define AF_FU_ALU 4'd0
`define AF_FU_BRANCH 4'd1
`define AF_FU_JAL 4'd2
`define AF_FU_JALR 4'd3
`define AF_FU_LOAD 4'd4
`define AF_FU_STA 4'd5
`define AF_FU_STD 4'd6
`define AF_FU_MUL 4'd7
`define AF_FU_DIV 4'd8
`define AF_FU_AMO 4'd9
`define AF_FU_FPU 4'd10
`define AF_FU_FLOAD 4'd11
`define AF_FU_FSTD 4'd12
`define AF_FU_CSR 4'd13
`define AF_FU_FENCE 4'd14
`define AF_FU_SYSTEM 4'd15

// Register operand types
`define AF_RT_W 2
`define AF_RT_NONE 2'd0
`define AF_RT_INT 2'd1
`define AF_RT_FP 2'd2

// Micro-op fields
`define AF_UOP_INST 31:0
`define AF_UOP_IMM 63:32
`define AF_UOP_FU 67:64
`define AF_UOP_RD_T 69:68
`define AF_UOP_RD 74:70
`define AF_UOP_RS1_T 76:75
`define AF_UOP_RS1 81:77
`define AF_UOP_RS2_T 83:82
`define AF_UOP_RS2 88:84
`define AF_UOP_RS3_T 90:89
`define AF_UOP_RS3 95:91
`define AF_UOP_FUSED 96
`define AF_UOP_CRACK 97
`define AF_UOP_LAST 98
`define AF_UOP_HWLEN 101:99
`define AF_UOP_PCOFF 105:102
`define AF_UOP_EXC 107:106
`define AF_UOP_EXCHI 108
`define AF_UOP_W 109

// Decode width and queue
`define AF_DEC_LANES 8
`define AF_UQ_DEPTH 48
`define AF_UQ_CNT_W 6
`define AF_GRP_ENTRIES 4

// Update record fields
`define AF_UPD_START_PC 38:0
`define AF_UPD_END_OFF 42:39
`define AF_UPD_PRED_TAKEN 43
`define AF_UPD_PRED_KIND 46:44
`define AF_UPD_PRED_TARGET 85:47
`define AF_UPD_META 117:86
`define AF_UPD_HIST 181:118
`define AF_UPD_RAS 200:182
`define AF_UPD_TAKEN 201
`define AF_UPD_OFF 205:202
`define AF_UPD_HWLEN 208:206
`define AF_UPD_KIND 211:209
`define AF_UPD_TARGET 250:212
`define AF_UPD_W 251

// Instruction cache geometry
`define AF_IC_SETS 64
`define AF_IC_SET_W 6
`define AF_IC_WAYS 8
`define AF_IC_WAY_W 3
`define AF_IC_TAG_W 28
`define AF_MSHRS 8
`define AF_MSHR_W 3

// AXI
`define AF_AXI_DATA_W 128
`define AF_AXI_ID_W 3

// Linked L0 BTB
`define AF_L0_ENTRIES 64
`define AF_L0_IDX_W 6
`define AF_BLOCK_W 34

// Prediction metadata fields, the rest of the field reads zero
`define AF_META_L0_HIT 0
`define AF_META_L0_IDX 6:1
`define AF_META_HIST_ADJ 7
`define AF_META_HIST_TOP 9:8
`define AF_META_QUIET 10

// Main BTB
`define AF_BTB_SETS 512
`define AF_BTB_SET_W 9
`define AF_BTB_WAYS 4
`define AF_BTB_TAG_W 24
`define AF_BTB_WAY_BITS 72
`define AF_BTB_ROW_W 288
`define AF_BTB_VALID 0
`define AF_BTB_TAG 24:1
`define AF_BTB_OFF 28:25
`define AF_BTB_KIND 31:29
`define AF_BTB_LEN 33:32
`define AF_BTB_TARGET 71:34

// Direction predictor
`define AF_BIM_ROWS 512
`define AF_BIM_ROW_W 9
`define AF_TAGE_TABLES 4
`define AF_TAGE_ROWS 256
`define AF_TAGE_IDX_W 8
`define AF_TAGE_TAG_W 8
`define AF_TAGE_SLOT_BITS 16
`define AF_TAGE_VALID 0
`define AF_TAGE_TAG 8:1
`define AF_TAGE_OFF 12:9
`define AF_TAGE_CTR 15:13

// Indirect target table
`define AF_ITT_ROWS 128
`define AF_ITT_IDX_W 7
`define AF_ITT_TAG_W 8
`define AF_ITT_ROW_BITS 49
`define AF_ITT_VALID 0
`define AF_ITT_TAG 8:1
`define AF_ITT_TARGET 46:9
`define AF_ITT_CONF 48:47

// Return stack
`define AF_RAS_DEPTH 32
`define AF_RAS_SP_W 5
`define AF_RAS_SLOTS 64
`define AF_RAS_PTR_W 7
`define AF_RAS_TOP 6:0
`define AF_RAS_WPTR 13:7
`define AF_RAS_SP 18:14
`define AF_RAS_NONE 2'd0
`define AF_RAS_PUSH 2'd1
`define AF_RAS_POP 2'd2

// Clear walk
`define AF_WALK_ROWS 256
`define AF_WALK_ROW_W 8

// Micro-op cache geometry
`define AF_UC_SETS 32
`define AF_UC_SET_W 5
`define AF_UC_WAYS 8
`define AF_UC_WAY_W 3
`define AF_UC_WAY_UOPS 6
`define AF_UC_ENTRY_UOPS 12
`define AF_UC_LANES 16
`define AF_UC_TAG_W 46
`define AF_UC_POS_W 3
`define AF_UC_ESC_W 3

// Register map (byte addresses)
`define AF_REG_ADDR_W 4
`define AF_REG_CTRL 4'h0
`define AF_REG_STATUS 4'h4
`define AF_REG_CONFIG 4'h8
`define AF_REG_ID 4'hc
`define AF_REG_ID_VALUE 32'h4146_0001

`endif
