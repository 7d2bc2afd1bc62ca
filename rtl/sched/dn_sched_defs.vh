// ----------------------------------------------------------------------------
// dn_sched_defs.vh
// Scheduler records, operations and packet table fields
// ----------------------------------------------------------------------------
`ifndef DN_SCHED_DEFS_VH
`define DN_SCHED_DEFS_VH

// ============================================================================
// Per-slot send state
// ============================================================================
`define DN_SQ_W                 239
`define DN_SQ_TAIL              8:0
`define DN_SQ_LIST_VALID        9
`define DN_SQ_CUR               18:10
`define DN_SQ_CUR_VALID         19
`define DN_SQ_OFFSET            51:20
`define DN_SQ_PSN               75:52
`define DN_SQ_GEN               83:76
`define DN_SQ_RD_OUT            88:84
`define DN_SQ_CONN_VALID        89
`define DN_SQ_PMTU              92:90
`define DN_SQ_PD                108:93
`define DN_SQ_MAX_RD            112:109
`define DN_SQ_CLASS             115:113
`define DN_SQ_ACK_COUNT         123:116
`define DN_SQ_PAUSED            124
`define DN_SQ_ERROR             125
`define DN_SQ_QUEUED            126
`define DN_SQ_CREDIT_WAIT       127
`define DN_SQ_SEND_INDEX        143:128
`define DN_SQ_TOKENS            175:144
`define DN_SQ_QPN               189:176
`define DN_SQ_RETRY_CNT         192:190
`define DN_SQ_RNR_RETRY         195:193
`define DN_SQ_TIMEOUT           200:196
`define DN_SQ_SCQN              210:201
`define DN_SQ_RELEASED          211
`define DN_SQ_RGEN              212
`define DN_SQ_SKIP              213
`define DN_SQ_FLOOR             237:214
`define DN_SQ_FAILED            238

// connection fields carried by a connection operation
`define DN_SCONN_W              44
`define DN_SCONN_PMTU           2:0
`define DN_SCONN_PD             18:3
`define DN_SCONN_MAX_RD         22:19
`define DN_SCONN_RETRY_CNT      25:23
`define DN_SCONN_RNR_RETRY      28:26
`define DN_SCONN_TIMEOUT        33:29
`define DN_SCONN_SCQN           43:34

// ============================================================================
// Per-WQE-slot records
// ============================================================================
// information written when the WQE arrives
`define DN_SW_W                 42
`define DN_SW_QPN               13:0
`define DN_SW_INDEX             29:14
`define DN_SW_OP                37:30
`define DN_SW_FLAGS             40:38
`define DN_SW_FLAGS_LOW         38
`define DN_SW_FLUSHED           41

// PSN range, written when the first packet is staged
`define DN_SP_W                 49
`define DN_SP_PSN               23:0
`define DN_SP_LAST              47:24
`define DN_SP_VALID             48

// successor in the QP's list
`define DN_SN_W                 10
`define DN_SN_SLOT              8:0
`define DN_SN_VALID             9

// ============================================================================
// State operations
// ============================================================================
`define DN_SOP_W                4
`define DN_SOP_LOAD_QP          4'd0
`define DN_SOP_LOAD_WQE         4'd1
`define DN_SOP_CONN             4'd2
`define DN_SOP_COMMIT           4'd3
`define DN_SOP_REQUEUE          4'd4
`define DN_SOP_PARK             4'd5
`define DN_SOP_CREDIT_PARK      4'd6
`define DN_SOP_WQEV             4'd7
`define DN_SOP_REWIND           4'd8
`define DN_SOP_ACK_ADVANCE      4'd9
`define DN_SOP_RETIRE           4'd10
`define DN_SOP_PAUSE            4'd11
`define DN_SOP_RESUME           4'd12
`define DN_SOP_CREDIT           4'd13
`define DN_SOP_QPERR            4'd14
`define DN_SOP_FILL             4'd15

// ============================================================================
// Packet table
// ============================================================================
// The entry number is carried in the low user bits of every payload read.
`define DN_PT_ENTRY_W           8

// discard commands
`define DN_DISC_ALL             1'b0
`define DN_DISC_BELOW           1'b1

// ============================================================================
// Answers for the response engine
// ============================================================================
// The response engine sets the top bit of its context and key tags.
`define DN_CTXRSP_TAG_TOP       23
`define DN_KRSP_TAG_TOP         104
// Whole-WQE checks of the staging engine set bit 7 of their key tags.
`define DN_KRSP_TAG_WQE         96

// ============================================================================
// Staging contexts
// ============================================================================
// what a staged step sends
`define DN_SKIND_PACKET         2'd0
`define DN_SKIND_FLUSH          2'd1
`define DN_SKIND_ERROR          2'd2
`define DN_SKIND_SKIP           2'd3

// one piece of a planned packet
`define DN_SPIECE_W             115
`define DN_SPIECE_VA            63:0
`define DN_SPIECE_LEN           76:64
`define DN_SPIECE_ROW           82:77
`define DN_SPIECE_KEY           114:83

// one translated part of a piece
`define DN_STRANS_W             83
`define DN_STRANS_PA            63:0
`define DN_STRANS_LEN           76:64
`define DN_STRANS_ROW           82:77

// payload read job of one staged packet
`define DN_SREAD_W              214
`define DN_SREAD_CTX            3:0
`define DN_SREAD_COUNT          7:4
`define DN_SREAD_CELLS          187:8
`define DN_SREAD_ENTRY          195:188
`define DN_SREAD_QPN            209:196
`define DN_SREAD_CLASS          212:210
`define DN_SREAD_AFTER_WPSN     213

`endif
