// ----------------------------------------------------------------------------
// dn_defs.vh
// Shared widths, fields, opcodes and encodings
// ----------------------------------------------------------------------------
`ifndef DN_DEFS_VH
`define DN_DEFS_VH

// ============================================================================
// Build options
// ============================================================================
`ifdef DN_NO_ATOMIC
`define DN_ATOMIC_EN        0
`else
`define DN_ATOMIC_EN        1
`endif
`ifdef DN_NO_SRQ
`define DN_SRQ_EN           0
`else
`define DN_SRQ_EN           1
`endif
`ifdef DN_NO_RATE_LIMIT
`define DN_RATE_LIMIT_EN    0
`else
`define DN_RATE_LIMIT_EN    1
`endif

// ============================================================================
// Sizes
// ============================================================================
`define DN_DATA_W           1024
`define DN_KEEP_W           128
`define DN_BEAT_BYTES       128
`define DN_HADDR_W          64
`define DN_AXI_ID_W         8
`define DN_AXIL_ADDR_W      20
`define DN_AXIL_DATA_W      32

`define DN_NUM_QP           16384
`define DN_QPN_W            14
`define DN_WIRE_QPN_W       24
`define DN_PSN_W            24
`define DN_MSN_W            24
`define DN_IDX_W            16
`define DN_PD_W             16
`define DN_KEY_W            32
`define DN_LEN_W            32
`define DN_MAX_MSG_BYTES    32'h8000_0000

`define DN_CSLOTS           1040
`define DN_CSLOT_W          11
`define DN_QPC_SETS         256
`define DN_QPC_WAYS         4
`define DN_QPC_OVERFLOW     16

`define DN_WSLOTS           512
`define DN_WSLOT_W          9

`define DN_CELLS            512
`define DN_CELL_W           9
`define DN_CELL_BYTES       256
`define DN_PKT_MAX_CELLS    20
`define DN_RX_CELLS         256
`define DN_RX_CELL_W        8
`define DN_RX_CELL_BYTES    512
`define DN_RX_CELL_ROWS     4
`define DN_RX_PKT_CELLS     10
`define DN_RX_PID_W         8
`define DN_RX_STALL_MAX     4

`define DN_TAGS             128
`define DN_TAG_W            7
`define DN_CTRL_TAGS        16
`define DN_RESP_TAGS        16

`define DN_NUM_CLASS        8
`define DN_CLASS_W          4
`define DN_CLASS_RESP       4'd8

`define DN_NUM_CQ           1024
`define DN_CQN_W            10
`define DN_NUM_SRQ          256
`define DN_SRQN_W           8
`define DN_NUM_VEC          64
`define DN_VEC_W            6

`define DN_KEY_ENTRIES      2048
`define DN_MTT_ENTRIES      4096
`define DN_RRE_DEPTH        16
`define DN_RRE_IDX_W        4
`define DN_RRE_CACHE        512

// ============================================================================
// Reset and initialization
// ============================================================================
// Longest RAM clear walks 16,384 bits as 128 words per bitmap and 1,040 context
// slots; the status bit, not this bound, is what software polls.
`define DN_INIT_CYCLES      2048

// ============================================================================
// Frame layout
// ============================================================================
`define DN_ETH_HDR_BYTES    14
`define DN_IPV4_HDR_BYTES   20
`define DN_IPV6_HDR_BYTES   40
`define DN_UDP_HDR_BYTES    8
`define DN_BTH_BYTES        12
`define DN_RETH_BYTES       16
`define DN_AETH_BYTES       4
`define DN_IMMDT_BYTES      4
`define DN_ATOMICETH_BYTES  28
`define DN_ATOMICACK_BYTES  8
`define DN_ICRC_BYTES       4
`define DN_ETHERTYPE_IPV4   16'h0800
`define DN_ETHERTYPE_IPV6   16'h86dd
`define DN_IP_PROTO_UDP     8'd17
`define DN_ROCE_UDP_PORT    16'd4791
`define DN_BTH_PKEY_DEFAULT 16'hffff

// ============================================================================
// BTH opcodes, reliable connection
// ============================================================================
`define DN_OP_SEND_FIRST        8'h00
`define DN_OP_SEND_MIDDLE       8'h01
`define DN_OP_SEND_LAST         8'h02
`define DN_OP_SEND_LAST_IMM     8'h03
`define DN_OP_SEND_ONLY         8'h04
`define DN_OP_SEND_ONLY_IMM     8'h05
`define DN_OP_WRITE_FIRST       8'h06
`define DN_OP_WRITE_MIDDLE      8'h07
`define DN_OP_WRITE_LAST        8'h08
`define DN_OP_WRITE_LAST_IMM    8'h09
`define DN_OP_WRITE_ONLY        8'h0a
`define DN_OP_WRITE_ONLY_IMM    8'h0b
`define DN_OP_READ_REQ          8'h0c
`define DN_OP_READ_RESP_FIRST   8'h0d
`define DN_OP_READ_RESP_MIDDLE  8'h0e
`define DN_OP_READ_RESP_LAST    8'h0f
`define DN_OP_READ_RESP_ONLY    8'h10
`define DN_OP_ACK               8'h11
`define DN_OP_ATOMIC_ACK        8'h12
`define DN_OP_CMP_SWAP          8'h13
`define DN_OP_FETCH_ADD         8'h14

// ============================================================================
// AETH syndrome
// ============================================================================
`define DN_AETH_ACK             3'b000
`define DN_AETH_RNR             3'b001
`define DN_AETH_NAK             3'b011
`define DN_AETH_CREDIT_NONE     5'h1f
`define DN_NAK_PSN_SEQ          5'd0
`define DN_NAK_INV_REQ          5'd1
`define DN_NAK_REM_ACCESS       5'd2
`define DN_NAK_REM_OP           5'd3

// ============================================================================
// Path MTU codes (IB encoding)
// ============================================================================
`define DN_PMTU_1024        3'd3
`define DN_PMTU_2048        3'd4
`define DN_PMTU_4096        3'd5

// ============================================================================
// QP states
// ============================================================================
`define DN_QPS_W            3
`define DN_QPS_RESET        3'd0
`define DN_QPS_INIT         3'd1
`define DN_QPS_RTR          3'd2
`define DN_QPS_RTS          3'd3
`define DN_QPS_ERROR        3'd6

// ============================================================================
// Send WQE, 128 bytes (bit ranges within the 1,024-bit line)
// ============================================================================
`define DN_WQE_W            1024
`define DN_WQE_OP           7:0
`define DN_WQE_FLAGS        15:8
`define DN_WQE_NUM_SGE      23:16
`define DN_WQE_IMM          63:32
`define DN_WQE_RADDR        127:64
`define DN_WQE_RKEY         159:128
`define DN_WQE_CMP          255:192
`define DN_WQE_SWAP_ADD     319:256
`define DN_WQE_SGE0         639:512
`define DN_WQE_SGE_W        128
`define DN_WQE_SGE_BASE     512

// flags
`define DN_WQEF_SIGNALED    0
`define DN_WQEF_FENCE       1
`define DN_WQEF_SOLICITED   2

// SGE, 16 bytes
`define DN_SGE_ADDR         63:0
`define DN_SGE_LEN          95:64
`define DN_SGE_LKEY         127:96

// work request opcodes
`define DN_WOP_W            8
`define DN_WOP_SEND         8'd0
`define DN_WOP_SEND_IMM     8'd1
`define DN_WOP_WRITE        8'd2
`define DN_WOP_WRITE_IMM    8'd3
`define DN_WOP_READ         8'd4
`define DN_WOP_CMP_SWAP     8'd5
`define DN_WOP_FETCH_ADD    8'd6
`define DN_WOP_MAX          8'd6

// ============================================================================
// Receive WQE, 64 bytes: four SGEs, a zero length ends the list
// ============================================================================
`define DN_RWQE_W           512
`define DN_RWQE_BYTES       64

// ============================================================================
// CQE, 64 bytes
// ============================================================================
`define DN_CQE_W            512
`define DN_CQE_BYTES        64
`define DN_CQE_QPN          23:0
`define DN_CQE_OPCODE       39:32
`define DN_CQE_STATUS       47:40
`define DN_CQE_WQE_IDX      63:48
`define DN_CQE_FLAGS        71:64
`define DN_CQE_BYTE_LEN     127:96
`define DN_CQE_IMM          159:128
`define DN_CQE_SRQN         199:192
`define DN_CQE_PHASE        511

// flags
`define DN_CQEF_SEND        0
`define DN_CQEF_IMM         1
`define DN_CQEF_SRQ         2

// receive completion opcodes
`define DN_CQE_OP_RECV          8'h80
`define DN_CQE_OP_RECV_IMM      8'h81
`define DN_CQE_OP_RECV_WRITE_IMM 8'h82

// completion status
`define DN_CQS_W                8
`define DN_CQS_SUCCESS          8'd0
`define DN_CQS_LOC_LEN_ERR      8'd1
`define DN_CQS_LOC_QP_OP_ERR    8'd2
`define DN_CQS_LOC_PROT_ERR     8'd3
`define DN_CQS_WR_FLUSH_ERR     8'd4
`define DN_CQS_BAD_RESP_ERR     8'd5
`define DN_CQS_LOC_ACCESS_ERR   8'd6
`define DN_CQS_REM_INV_REQ_ERR  8'd7
`define DN_CQS_REM_ACCESS_ERR   8'd8
`define DN_CQS_REM_OP_ERR       8'd9
`define DN_CQS_RETRY_EXC_ERR    8'd10
`define DN_CQS_RNR_RETRY_EXC_ERR 8'd11
`define DN_CQS_FATAL_ERR        8'd12

// ============================================================================
// QP context line, 128 bytes
// ============================================================================
`define DN_QPC_W            1024
`define DN_QPC_CONN_W       512
`define DN_QPC_DYN_W        512

// connection segment, bytes 0 to 63, owned by software
`define DN_QPC_SQ_BASE      63:0
`define DN_QPC_SQ_LOG       3:0
`define DN_QPC_RQ_BASE      127:64
`define DN_QPC_RQ_LOG       67:64
`define DN_QPC_DIP          255:128
`define DN_QPC_DMAC         303:256
`define DN_QPC_UDP_SPORT    319:304
`define DN_QPC_DQPN         343:320
`define DN_QPC_FLAGS        351:344
`define DN_QPC_PMTU         354:352
`define DN_QPC_CLASS        362:360
`define DN_QPC_PREFETCH     367:364
`define DN_QPC_TCLASS       375:368
`define DN_QPC_HOP_LIMIT    383:376
`define DN_QPC_PKEY         399:384
`define DN_QPC_SCQN         409:400
`define DN_QPC_RCQN         425:416
`define DN_QPC_SRQN         439:432
`define DN_QPC_RETRY_CNT    442:440
`define DN_QPC_RNR_RETRY    446:444
`define DN_QPC_TIMEOUT      452:448
`define DN_QPC_MIN_RNR      460:456
`define DN_QPC_MAX_RD_ATOM  467:464
`define DN_QPC_SLOT_BUDGET  479:472
`define DN_QPC_PD           495:480
`define DN_QPC_RATE         511:496

// connection flags
`define DN_QPCF_IPV6        0
`define DN_QPCF_REM_WRITE   1
`define DN_QPCF_REM_READ    2
`define DN_QPCF_REM_ATOMIC  3
`define DN_QPCF_SRQ         4
`define DN_QPCF_RATE_LIMIT  5

// requester segment, bytes 64 to 95, ranges within the 512-bit dynamic half
`define DN_DYN_SQ_PSN       23:0
`define DN_DYN_RETRY_LEFT   26:24
`define DN_DYN_RNR_LEFT     30:28
`define DN_DYN_UNA_PSN      55:32
`define DN_DYN_RD_OUTST     63:56
`define DN_DYN_SQ_FETCH     79:64
`define DN_DYN_SQ_RETIRE    95:80
`define DN_DYN_RD_RESP_PSN  119:96
`define DN_DYN_REQ_FLAGS    127:120
`define DN_DYN_TOKENS       159:128
`define DN_DYN_SQ_SEND      175:160

// responder segment, bytes 96 to 127, ranges within the dynamic half
`define DN_DYN_EPSN         279:256
`define DN_DYN_STATE        282:280
`define DN_DYN_MSN          311:288
`define DN_DYN_RRE_HEAD     315:312
`define DN_DYN_RRE_TAIL     319:316
`define DN_DYN_RCV_WQE      335:320
`define DN_DYN_RESP_FLAGS   343:336
`define DN_DYN_ACK_CNT      351:344
`define DN_DYN_ACK_PSN      375:352
`define DN_DYN_RCV_OFFSET   415:384
`define DN_DYN_WR_VA        479:416
`define DN_DYN_WR_RKEY      511:480

// responder flags
`define DN_RSPF_NAK_SENT    0
`define DN_RSPF_ACK_PEND    1
`define DN_RSPF_IN_SEND     2
`define DN_RSPF_IN_WRITE    3
`define DN_RSPF_SRQ_WQE     5

// ============================================================================
// Memory key table entry (MPT), 32 bytes
// ============================================================================
`define DN_MPT_W            256
`define DN_MPT_BASE_VA      63:0
`define DN_MPT_LENGTH       127:64
`define DN_MPT_KEY_TAG      135:128
`define DN_MPT_ACCESS       143:136
`define DN_MPT_PAGE_2M      144
`define DN_MPT_PD           175:160
`define DN_MPT_MTT_BASE     223:192

// access flags
`define DN_ACC_W            4
`define DN_ACC_LOCAL_WRITE  0
`define DN_ACC_REM_READ     1
`define DN_ACC_REM_WRITE    2
`define DN_ACC_REM_ATOMIC   3
`define DN_ACC_VALID        7

// key: index in bits 31:8, tag in bits 7:0
`define DN_KEY_INDEX        31:8
`define DN_KEY_TAG          7:0

// translation entry, 8 bytes: page address, bit 0 valid
`define DN_MTT_BYTES        8
`define DN_MTT_VALID        0

// ============================================================================
// Responder resource entry, 32 bytes
// ============================================================================
`define DN_RRE_W            256
`define DN_RRE_TYPE         7:0
`define DN_RRE_FLAGS        15:8
`define DN_RRE_MSN          31:16
`define DN_RRE_PSN          55:32
`define DN_RRE_MSN_HI       63:56
`define DN_RRE_VA           127:64
`define DN_RRE_RKEY         159:128
`define DN_RRE_LEN          191:160
`define DN_RRE_RESULT       255:192

`define DN_RRE_READ         8'd0
`define DN_RRE_CMP_SWAP     8'd1
`define DN_RRE_FETCH_ADD    8'd2
`define DN_RREF_VALID       0
`define DN_RREF_DONE        1

// ============================================================================
// Event queue entry, 16 bytes
// ============================================================================
`define DN_EQE_W            128
`define DN_EQE_TYPE         7:0
`define DN_EQE_SYNDROME     15:8
`define DN_EQE_NUMBER       55:32
`define DN_EQE_PHASE        127

`define DN_EV_CQ_ERROR      8'd1
`define DN_EV_QP_ERROR      8'd2
`define DN_EV_FATAL         8'd3

// ============================================================================
// Register map, byte offsets
// ============================================================================
`define DN_REG_ID               20'h00000
`define DN_REG_CTRL             20'h00004
`define DN_REG_STATUS           20'h00008
`define DN_REG_QPC_BASE_LO      20'h00010
`define DN_REG_QPC_BASE_HI      20'h00014
`define DN_REG_MPT_BASE_LO      20'h00018
`define DN_REG_MPT_BASE_HI      20'h0001c
`define DN_REG_MTT_BASE_LO      20'h00020
`define DN_REG_MTT_BASE_HI      20'h00024
`define DN_REG_RRE_BASE_LO      20'h00028
`define DN_REG_RRE_BASE_HI      20'h0002c
`define DN_REG_EQ_BASE_LO       20'h00030
`define DN_REG_EQ_BASE_HI       20'h00034
`define DN_REG_EQ_CTRL          20'h00038
`define DN_REG_EQ_CI            20'h0003c
`define DN_REG_MAC_LO           20'h00040
`define DN_REG_MAC_HI           20'h00044
`define DN_REG_IPV4             20'h00048
`define DN_REG_IPV6_0           20'h00050
`define DN_REG_CLASS_WEIGHT     20'h00060
`define DN_REG_RESP_SHARE       20'h00080
`define DN_REG_QP_CELL_CAP      20'h00084
`define DN_REG_PASS_LIMIT       20'h00088
`define DN_REG_ACK_REQ_INTV     20'h0008c
`define DN_REG_TIMER_TICK       20'h00090
`define DN_REG_ACK_COALESCE     20'h00094
`define DN_REG_STAGE_LIMIT      20'h0009c
`define DN_REG_CLASS_LIMIT      20'h000a0
`define DN_REG_CMD_ARG          20'h00100
`define DN_REG_CMD_OP           20'h00118
`define DN_REG_CMD_STATUS       20'h0011c
`define DN_REG_COUNTER          20'h00200
`define DN_REG_DB_SQ            20'h01000
`define DN_REG_DB_RQ            20'h01004
`define DN_REG_DB_SRQ           20'h01008
`define DN_REG_DB_CQ            20'h0100c
`define DN_REG_DB_CQ_ARM        20'h01010
`define DN_REG_VECTOR           20'h02000

`define DN_ID_VALUE             32'h444e0100

// CTRL bits
`define DN_CTRL_ENABLE          0
// STATUS bits
`define DN_STATUS_INIT_DONE     0
`define DN_STATUS_FATAL         1

// doorbell word
`define DN_DB_QN                13:0
`define DN_DB_INDEX             31:16

// CQ arm doorbell word: bit 14 solicited only
`define DN_DB_ARM_SOLICITED     14

// defaults
`define DN_DEF_CLASS_WEIGHT     16'd4096
`define DN_DEF_RESP_SHARE       8'd128
`define DN_DEF_QP_CELL_CAP      10'd176
`define DN_DEF_CLASS_LIMIT      10'd192
`define DN_DEF_PASS_LIMIT       8'd4
`define DN_DEF_ACK_REQ_INTV     8'd16
`define DN_DEF_ACK_COALESCE     8'd8
`define DN_DEF_TIMER_TICK       16'd1024
`define DN_DEF_STAGE_LIMIT      16'd1024

// counters, index into the counter block
`define DN_CNT_W                32
`define DN_NUM_CNT              16
`define DN_CNT_TX_FRAMES        4'd0
`define DN_CNT_RX_FRAMES        4'd1
`define DN_CNT_RX_ICRC_DROP     4'd2
`define DN_CNT_RX_MAC_DROP      4'd3
`define DN_CNT_RX_NONROCE_DROP  4'd4
`define DN_CNT_RX_QP_DROP       4'd5
`define DN_CNT_RX_PARK_DROP     4'd6
`define DN_CNT_RX_DUP           4'd7
`define DN_CNT_RX_SEQ_NAK       4'd8
`define DN_CNT_RNR_NAK_SENT     4'd9
`define DN_CNT_RETRANSMIT       4'd10
`define DN_CNT_TIMEOUT          4'd11
`define DN_CNT_CQ_OVERFLOW      4'd12
`define DN_CNT_CQE              4'd13
`define DN_CNT_INTERRUPT        4'd14
`define DN_CNT_DMA_ERROR        4'd15

// ============================================================================
// Commands
// ============================================================================
`define DN_CMD_OP_W             4
`define DN_CMD_QP_CREATE        4'd1
`define DN_CMD_QP_MODIFY        4'd2
`define DN_CMD_QP_DESTROY       4'd3
`define DN_CMD_KEY_INVALIDATE   4'd4
`define DN_CMD_CQ_CREATE        4'd5
`define DN_CMD_CQ_DESTROY       4'd6
`define DN_CMD_SRQ_CREATE       4'd7
`define DN_CMD_SRQ_DESTROY      4'd8

`define DN_CMDS_OK              8'd0
`define DN_CMDS_BAD_OP          8'd1
`define DN_CMDS_BAD_ARG         8'd2
`define DN_CMDS_HOST_ERR        8'd3
`define DN_CMDS_BUSY            8'd4

// command word to the units: op, then six arguments
`define DN_CMD_W                196
`define DN_CMD_OP               3:0
`define DN_CMD_ARG0             35:4
`define DN_CMD_ARG1             67:36
`define DN_CMD_ARG2             99:68
`define DN_CMD_ARG3             131:100
`define DN_CMD_ARG4             163:132
`define DN_CMD_ARG5             195:164

// ============================================================================
// Configuration bundle from the register file
// ============================================================================
`define DN_CFG_W                1024
`define DN_CFG_ENABLE           0
`define DN_CFG_QPC_BASE         127:64
`define DN_CFG_MPT_BASE         191:128
`define DN_CFG_MTT_BASE         255:192
`define DN_CFG_RRE_BASE         319:256
`define DN_CFG_EQ_BASE          383:320
`define DN_CFG_EQ_LOG           387:384
`define DN_CFG_EQ_ENABLE        388
`define DN_CFG_EQ_VECTOR        397:392
`define DN_CFG_EQ_CI            415:400
`define DN_CFG_MAC              463:416
`define DN_CFG_IPV4             495:464
`define DN_CFG_IPV6             623:496
`define DN_CFG_WEIGHTS          751:624
`define DN_CFG_RESP_SHARE       759:752
`define DN_CFG_QP_CELL_CAP      769:760
`define DN_CFG_PASS_LIMIT       783:776
`define DN_CFG_ACK_REQ_INTV     791:784
`define DN_CFG_ACK_COALESCE     799:792
`define DN_CFG_TIMER_TICK       815:800
`define DN_CFG_CLASS_LIMITS     895:816
`define DN_CFG_STAGE_LIMIT      911:896

// ============================================================================
// Internal channels between units
// ============================================================================

// doorbell, register file to doorbell manager
`define DN_DBELL_W              32
`define DN_DBELL_KIND           1:0
`define DN_DBELL_QN             15:2
`define DN_DBELL_PI             31:16
`define DN_DBK_SQ               2'd0
`define DN_DBK_RQ               2'd1
`define DN_DBK_SRQ              2'd2

// CQ doorbell, register file to completion engine
`define DN_CQDB_W               28
`define DN_CQDB_KIND            1:0
`define DN_CQDB_CQN             11:2
`define DN_CQDB_CI              27:12
`define DN_CQDBK_CI             2'd0
`define DN_CQDBK_ARM            2'd1
`define DN_CQDBK_ARM_SOL        2'd2

// active QP, doorbell manager to prefetcher
`define DN_ACT_W                30
`define DN_ACT_QPN              13:0
`define DN_ACT_PI               29:14

// active bit request, prefetcher to doorbell manager (one ordered channel)
`define DN_ACTREQ_W             32
`define DN_ACTREQ_OP            1:0
`define DN_ACTREQ_QPN           15:2
`define DN_ACTREQ_PI            31:16
`define DN_ACTOP_CLEAR_IF_PI    2'd0
`define DN_ACTOP_CLEAR_BUDGET   2'd1
`define DN_ACTOP_SET            2'd2
`define DN_ACTOP_CLEAR_IDLE     2'd3

// receive WQE take, commit stage to doorbell manager: the doorbell manager
// holds each RQ's and SRQ's producer and consumer index and hands out the next
// index, or empty, with the producer index as it stood before the take
`define DN_PIREQ_W              17
`define DN_PIREQ_QN             13:0
`define DN_PIREQ_KIND           15:14
`define DN_PIREQ_TAKE           16
`define DN_PIK_RQ               2'd0
`define DN_PIK_SRQ              2'd1
`define DN_PIRSP_W              33
`define DN_PIRSP_INDEX          15:0
`define DN_PIRSP_EMPTY          16
`define DN_PIRSP_PI             32:17

// receive flush range, doorbell manager to completion engine: indices from
// the first receive WQE without a CQE to the producer of a QP in ERROR, sent
// on the error, and from consumer to producer on every later RQ doorbell.
// FAILED gives the first WQE of an error's range status 6.
`define DN_RQFL_W               47
`define DN_RQFL_QPN             13:0
`define DN_RQFL_CI              29:14
`define DN_RQFL_PI              45:30
`define DN_RQFL_FAILED          46

// receive queue notice, responder to doorbell manager: a receive WQE whose
// CQE was handed to the completion engine, or a QP error, in the order the
// responder saw them. An error with FAILED names in INDEX the RQ WQE whose
// placement write failed.
`define DN_RQNOTE_W             32
`define DN_RQNOTE_QPN           13:0
`define DN_RQNOTE_INDEX         29:14
`define DN_RQNOTE_ERROR         30
`define DN_RQNOTE_FAILED        31

// SRQ WQE of a message cut by its QP's error, commit stage to responder,
// with the receive CQ, SRQ and PMTU that the error notice carried
`define DN_RXCUT_W              107
`define DN_RXCUT_QPN            13:0
`define DN_RXCUT_INDEX          29:14
`define DN_RXCUT_EPSN           53:30
`define DN_RXCUT_OFFSET         85:54
`define DN_RXCUT_RCQN           95:86
`define DN_RXCUT_SRQN           103:96
`define DN_RXCUT_PMTU           106:104

// context lookup request: qpn, pin kind, client tag
`define DN_CTXREQ_W             24
`define DN_CTXREQ_QPN           13:0
`define DN_CTXREQ_PIN           15:14
`define DN_CTXREQ_TAG           23:16
`define DN_PIN_NONE             2'd0
`define DN_PIN_SHORT            2'd1
`define DN_PIN_LONG             2'd2

// context lookup response: status, slot, state, tag, connection segment
`define DN_CTXRSP_W             550
`define DN_CTXRSP_STATUS        1:0
`define DN_CTXRSP_STATE         4:2
`define DN_CTXRSP_CSLOT         15:5
`define DN_CTXRSP_TAG           23:16
`define DN_CTXRSP_QPN           37:24
`define DN_CTXRSP_CONN          549:38
`define DN_CTXS_OK              2'd0
`define DN_CTXS_NO_QP           2'd1
`define DN_CTXS_RETRY           2'd2
`define DN_CTXS_HOST_ERR        2'd3

// unpin: slot and pin kind
`define DN_UNPIN_W              13
`define DN_UNPIN_CSLOT          10:0
`define DN_UNPIN_PIN            12:11

// QP state change, completion engine to context cache
`define DN_QPST_W               17
`define DN_QPST_QPN             13:0
`define DN_QPST_STATE           16:14

// error notice broadcast to the units that drop a QP's work, with the
// connection fields of a cut SRQ WQE's flush CQE
`define DN_QPERR_W              46
`define DN_QPERR_QPN            13:0
`define DN_QPERR_CSLOT          24:14
`define DN_QPERR_RCQN           34:25
`define DN_QPERR_SRQN           42:35
`define DN_QPERR_PMTU           45:43

// new WQE, prefetcher to scheduler
`define DN_WQEV_W               68
`define DN_WQEV_QPN             13:0
`define DN_WQEV_CSLOT           24:14
`define DN_WQEV_WSLOT           33:25
`define DN_WQEV_INDEX           49:34
`define DN_WQEV_FLUSHED         50
`define DN_WQEV_OP              58:51
`define DN_WQEV_FLAGS           61:59
`define DN_WQEV_CLASS           65:62
`define DN_WQEV_STALE           66
`define DN_WQEV_RGEN            67

// WQE slot free, scheduler to prefetcher
`define DN_WFREE_W              52
`define DN_WFREE_WSLOT          8:0
`define DN_WFREE_QPN            22:9
`define DN_WFREE_KIND           24:23
`define DN_WFREE_CSLOT          35:25
`define DN_WFREE_INDEX          51:36
`define DN_WFREEK_FREE          2'd0
`define DN_WFREEK_PARK          2'd1
`define DN_WFREEK_UNPARK        2'd2

// host read request: address, beats (1 to 4), user field returned with data
`define DN_RDREQ_W              96
`define DN_RDREQ_ADDR           63:0
`define DN_RDREQ_BEATS          66:64
`define DN_RDREQ_USER           95:72

// host read data to a client: data, beat number, last, error, user field
`define DN_RDDAT_W              1056
`define DN_RDDAT_DATA           1023:0
`define DN_RDDAT_BEAT           1025:1024
`define DN_RDDAT_LAST           1026
`define DN_RDDAT_ERR            1027
`define DN_RDDAT_USER           1055:1032

// payload read request, scheduler to DMA: the rows the beats land in
`define DN_PRDREQ_W             160
`define DN_PRDREQ_ADDR          63:0
`define DN_PRDREQ_BEATS         66:64
`define DN_PRDREQ_CLASS         71:68
`define DN_PRDREQ_ROW0          81:72
`define DN_PRDREQ_ROW1          91:82
`define DN_PRDREQ_ROW2          101:92
`define DN_PRDREQ_ROW3          111:102
`define DN_PRDREQ_USER          135:112

// payload read done, DMA to scheduler
`define DN_PRDDONE_W            25
`define DN_PRDDONE_USER         23:0
`define DN_PRDDONE_ERR          24

// payload row write, DMA to payload buffer: cell row and data
`define DN_PROW_W               1034
`define DN_PROW_ROW             9:0
`define DN_PROW_DATA            1033:10

// host write beat: first beat carries address and beat count
`define DN_WRBEAT_W             1240
`define DN_WRBEAT_DATA          1023:0
`define DN_WRBEAT_STRB          1151:1024
`define DN_WRBEAT_ADDR          1215:1152
`define DN_WRBEAT_BEATS         1218:1216
`define DN_WRBEAT_LAST          1219
`define DN_WRBEAT_USER          1239:1220

// host write done, DMA to client, in issue order per client
`define DN_WRDONE_W             21
`define DN_WRDONE_USER          19:0
`define DN_WRDONE_ERR           20

// write number counters, 16 bits, wrap compared as signed differences
`define DN_WRNUM_W              16

// key lookup request and response
`define DN_KREQ_W               183
`define DN_KREQ_KEY             31:0
`define DN_KREQ_VA              95:32
`define DN_KREQ_LEN             127:96
`define DN_KREQ_ACCESS          131:128
`define DN_KREQ_PD              147:132
`define DN_KREQ_TAG             163:148
`define DN_KREQ_REMOTE          164
`define DN_KREQ_LINE_CHECK      165
`define DN_KREQ_STEP            182:166
`define DN_KRSP_W               105
`define DN_KRSP_STATUS          2:0
`define DN_KRSP_PA              66:3
`define DN_KRSP_PAGE_LEFT       88:67
`define DN_KRSP_TAG             104:89
`define DN_KS_OK                3'd0
`define DN_KS_BAD_KEY           3'd1
`define DN_KS_BAD_PD            3'd2
`define DN_KS_BAD_ACCESS        3'd3
`define DN_KS_BOUNDS            3'd4
`define DN_KS_RETRY             3'd5
`define DN_KS_HOST_ERR          3'd6

// packet descriptor, scheduler to builder
`define DN_PKT_W                768
`define DN_PKT_CSLOT            10:0
`define DN_PKT_QPN              24:11
`define DN_PKT_OPCODE           32:25
`define DN_PKT_PSN              56:33
`define DN_PKT_ACKREQ           57
`define DN_PKT_SOLICITED        58
`define DN_PKT_PAYLOAD_LEN      71:59
`define DN_PKT_CLASS            75:72
`define DN_PKT_RADDR            139:76
`define DN_PKT_RKEY             171:140
`define DN_PKT_DMALEN           203:172
`define DN_PKT_IMM              235:204
`define DN_PKT_ATOMIC_CMP       299:236
`define DN_PKT_ATOMIC_SWAP      363:300
`define DN_PKT_AETH             395:364
`define DN_PKT_NUM_PIECES       398:396
`define DN_PKT_PIECES           503:400
`define DN_PKT_PIECE_W          26
`define DN_PKT_CELLS            683:504
`define DN_PKT_NUM_CELLS        688:684
`define DN_PKT_GEN              696:689

// An atomic acknowledge carries the original remote data in the swap field.

// payload piece inside a packet: first row, start byte within it, length
`define DN_PIECE_ROW            5:0
`define DN_PIECE_OFFSET         12:6
`define DN_PIECE_LEN            25:13

// cell request, scheduler to payload buffer
`define DN_ALLOC_W              21
`define DN_ALLOC_CELLS          4:0
`define DN_ALLOC_CLASS          8:5
`define DN_ALLOC_CSLOT          19:9
`define DN_ALLOC_WITHDRAW       20

// cell grant or refusal, payload buffer to scheduler
`define DN_ALLOCRSP_W           201
`define DN_ALLOCRSP_GRANT       0
`define DN_ALLOCRSP_CSLOT       11:1
`define DN_ALLOCRSP_CLASS       15:12
`define DN_ALLOCRSP_COUNT       20:16
`define DN_ALLOCRSP_CELLS       200:21

// payload buffer row read, builder to payload buffer
`define DN_PBRD_W               10
`define DN_PBRD_ROW             9:0

// RX packet handoff, receive parser to responder and requester reliability;
// an atomic acknowledge carries the original remote data in the swap field
`define DN_RXPKT_W              512
`define DN_RXPKT_PID            7:0
`define DN_RXPKT_CSLOT          18:8
`define DN_RXPKT_QPN            32:19
`define DN_RXPKT_OPCODE         40:33
`define DN_RXPKT_PSN            64:41
`define DN_RXPKT_CLASS          66:65
`define DN_RXPKT_PAYLOAD_OFF    78:67
`define DN_RXPKT_PAYLOAD_LEN    91:79
`define DN_RXPKT_RADDR          155:92
`define DN_RXPKT_RKEY           187:156
`define DN_RXPKT_DMALEN         219:188
`define DN_RXPKT_IMM            251:220
`define DN_RXPKT_ATOMIC_CMP     315:252
`define DN_RXPKT_ATOMIC_SWAP    379:316
`define DN_RXPKT_AETH           411:380
`define DN_RXPKT_RQ_INDEX       427:412
`define DN_RXPKT_RRE_INDEX      431:428
`define DN_RXPKT_ACKREQ         432
`define DN_RXPKT_MSG_FIRST      433
`define DN_RXPKT_MSG_LAST       434
`define DN_RXPKT_SRQ            435
`define DN_RXPKT_MSG_OFFSET     467:436
`define DN_RXPKT_SOLICITED      468

// committed request classes
`define DN_RXC_NEW              2'd0
`define DN_RXC_DUP              2'd1
`define DN_RXC_RNR              2'd2
`define DN_RXC_INVALID          2'd3

// RX buffer row read: packet and row within it
`define DN_RXRD_W               14
`define DN_RXRD_PID             7:0
`define DN_RXRD_ROW             13:8
`define DN_RXRD_BANK            8

// response event, receive parser to responder
`define DN_RSPEV_W              96
`define DN_RSPEV_QPN            13:0
`define DN_RSPEV_CSLOT          24:14
`define DN_RSPEV_KIND           27:25
`define DN_RSPEV_PSN            51:28
`define DN_RSPEV_MSN            75:52
`define DN_RSPEV_SYNDROME       83:76
`define DN_RSPEV_RRE_INDEX      87:84
`define DN_RSPK_ACK             3'd0
`define DN_RSPK_NAK             3'd1
`define DN_RSPK_RNR             3'd2
`define DN_RSPK_READ            3'd3
`define DN_RSPK_ATOMIC          3'd4

// response job, responder to scheduler
`define DN_RJOB_W               280
`define DN_RJOB_QPN             13:0
`define DN_RJOB_CSLOT           24:14
`define DN_RJOB_KIND            27:25
`define DN_RJOB_PSN             51:28
`define DN_RJOB_AETH            83:52
`define DN_RJOB_VA              147:84
`define DN_RJOB_RKEY            179:148
`define DN_RJOB_LEN             211:180
`define DN_RJOB_RRE_INDEX       215:212
`define DN_RJOB_RESULT          279:216

// response job done, scheduler to responder
`define DN_RJDONE_W             20
`define DN_RJDONE_QPN           13:0
`define DN_RJDONE_RRE_INDEX     17:14
`define DN_RJDONE_LAST          18

// WQE PSN range, scheduler to requester reliability, in post order per QP
`define DN_WPSN_W               192
`define DN_WPSN_QPN             13:0
`define DN_WPSN_CSLOT           24:14
`define DN_WPSN_WSLOT           33:25
`define DN_WPSN_INDEX           49:34
`define DN_WPSN_FIRST_PSN       73:50
`define DN_WPSN_LAST_PSN        97:74
`define DN_WPSN_OP              105:98
`define DN_WPSN_SIGNALED        106
`define DN_WPSN_FLUSHED         107
`define DN_WPSN_ERROR           115:108
`define DN_WPSN_RETRY_CNT       118:116
`define DN_WPSN_RGEN            119
`define DN_WPSN_RNR_RETRY       122:120
`define DN_WPSN_TIMEOUT         127:123
`define DN_WPSN_SCQN            137:128
`define DN_WPSN_PMTU            142:140
`define DN_WPSN_MSG_LEN         175:144
`define DN_WPSN_PD              191:176

// reliability command, requester reliability to scheduler
`define DN_RCMD_W               96
`define DN_RCMD_KIND            2:0
`define DN_RCMD_QPN             16:3
`define DN_RCMD_CSLOT           27:17
`define DN_RCMD_PSN             51:28
`define DN_RCMD_WSLOT           60:52
`define DN_RCMD_INDEX           76:61
`define DN_RCMD_FAIL            77
`define DN_RCMD_DROP            78
`define DN_RCMD_RGEN            79
`define DN_RCMDK_REWIND         3'd0
`define DN_RCMDK_ACK_ADVANCE    3'd1
`define DN_RCMDK_RETIRE         3'd2
`define DN_RCMDK_PAUSE          3'd3
`define DN_RCMDK_RESUME         3'd4
`define DN_RCMDK_CREDIT         3'd5
`define DN_RCMDK_REFETCH        3'd6

// completion, requester reliability or responder to completion engine
`define DN_CPL_W                136
`define DN_CPL_QPN              13:0
`define DN_CPL_CQN              23:14
`define DN_CPL_OPCODE           31:24
`define DN_CPL_STATUS           39:32
`define DN_CPL_INDEX            55:40
`define DN_CPL_FLAGS            63:56
`define DN_CPL_BYTE_LEN         95:64
`define DN_CPL_IMM              127:96
`define DN_CPL_SRQN             135:128
// completion flags are the CQE flags, plus a solicited event bit
`define DN_CPLF_SOLICITED       7

// dynamic segment field masks travel as whole 512-bit halves
`define DN_DYN_GATHER_LAT       3

// dynamic half broadcast on a fill: slot and data
`define DN_DYNFILL_W            523
`define DN_DYNFILL_CSLOT        10:0
`define DN_DYNFILL_DATA         522:11

// slot-only payloads: gather request, connection segment read request
`define DN_SLOTREQ_W            11

// interrupt vector read: request is the vector number, response below
`define DN_VECRSP_W             97
`define DN_VECRSP_ADDR          63:0
`define DN_VECRSP_DATA          95:64
`define DN_VECRSP_MASK          96

// WQE body read request is the 9-bit slot, response the 1,024-bit WQE
`define DN_WRDREQ_W             9

// RX packet done notice is the 8-bit packet id, payload cell free the cell
`define DN_RXDONE_W             8
`define DN_PBFREE_W             9

// command completion from each target unit, in this bit order
`define DN_CMD_UNITS            5
`define DN_CMDU_DB              0
`define DN_CMDU_QPC             1
`define DN_CMDU_KEY             2
`define DN_CMDU_CQE             3
`define DN_CMDU_RESP            4

// ============================================================================
// Context cache lookup pipeline
// ============================================================================
// request inside the context cache: client, operation, pin kind, tag, qpn;
// a state change carries the new state in the low tag bits
`define DN_QPCREQ_W             29
`define DN_QPCREQ_QPN           13:0
`define DN_QPCREQ_TAG           21:14
`define DN_QPCREQ_PIN           23:22
`define DN_QPCREQ_OP            25:24
`define DN_QPCREQ_SRC           28:26
`define DN_QPCSRC_WCTX          3'd0
`define DN_QPCSRC_SCTX          3'd1
`define DN_QPCSRC_CCTX          3'd2
`define DN_QPCSRC_RCTX          3'd3
`define DN_QPCSRC_CMD           3'd4
`define DN_QPCSRC_QPST          3'd5
`define DN_QPCOP_LOOKUP         2'd0
`define DN_QPCOP_CREATE         2'd1
`define DN_QPCOP_DESTROY        2'd2
`define DN_QPCOP_STATE          2'd3

// ============================================================================
// Key cache geometry
// ============================================================================
// key slot and key tag split the 24-bit key index
`define DN_KEY_SLOT_W           11
`define DN_KEY_MPT_TAG_W        13

// translation lines of 16 entries in sets of 4 ways, set and tag split the
// line number
`define DN_KEY_LINE_W           28
`define DN_KEY_WAYS             4
`define DN_KEY_SET_W            6
`define DN_KEY_LINE_TAG_W       22

// a fill is named by its key index or by its translation line number
`define DN_KEY_FILL_ID_W        28

// ============================================================================
// Responder receive WQE cache and receive cap
// ============================================================================
// key of a message's receive WQE: SRQ flag, QPN or SRQN, WQE index, WQE line
// address, entry
`define DN_RWQE_INDEX_W         8
`define DN_RWQE_KEY_W           97

// receive WQE posted behind one just taken, read ahead by the responder
`define DN_RAHEAD_W             44
`define DN_RAHEAD_SRQ           0
`define DN_RAHEAD_INDEX         16:1
`define DN_RAHEAD_QN            30:17
`define DN_RAHEAD_CSLOT         41:31
`define DN_RAHEAD_COUNT         43:42

// commit number of a request in the responder, compared as a signed difference
`define DN_RSEQ_W               20

// responder flag: an RNR NAK was sent for a request dropped at the receive cap,
// cleared when the expected PSN is taken
`define DN_RSPF_CAP_NAK         4

// -----------------------------------------------------------------------------
// Requester reliability: retire requests from the event stage
// -----------------------------------------------------------------------------
`define DN_RELREQ_W             201
`define DN_RELREQ_APPEND        0
`define DN_RELREQ_CSLOT         11:1
`define DN_RELREQ_UNA           35:12
`define DN_RELREQ_FLUSH         36
`define DN_RELREQ_FORCE         37
`define DN_RELREQ_STATUS        45:38
`define DN_RELREQ_ADVANCE       46
`define DN_RELREQ_REWIND        47
`define DN_RELREQ_PAUSE         48
`define DN_RELREQ_RESUME        49
`define DN_RELREQ_WSLOT         58:50
`define DN_RELREQ_INDEX         74:59
`define DN_RELREQ_FIRST         98:75
`define DN_RELREQ_LAST          122:99
`define DN_RELREQ_OP            130:123
`define DN_RELREQ_SIGNALED      131
`define DN_RELREQ_FLUSHED       132
`define DN_RELREQ_ERROR         140:133
`define DN_RELREQ_LENGTH        172:141
`define DN_RELREQ_QPN           186:173
`define DN_RELREQ_SCQN          196:187
`define DN_RELREQ_RELEASE       197
`define DN_RELREQ_REFETCH       198
`define DN_RELREQ_EMPTY         199
`define DN_RELREQ_RGEN          200

// -----------------------------------------------------------------------------
// Requester reliability: event kinds, flags and the event stage's QP word
// -----------------------------------------------------------------------------
`define DN_REL_TICK_W           24
`define DN_RELEV_WPSN           3'd0
`define DN_RELEV_RSP            3'd1
`define DN_RELEV_TIMER          3'd2
`define DN_RELEV_WAKE           3'd3
`define DN_RELEV_QPERR          3'd4
`define DN_RELEV_STOP           3'd5
`define DN_RELF_RECOVER         0
`define DN_RELF_PAUSED          1
`define DN_RELF_ERROR           2
`define DN_RELF_FLUSH           3
`define DN_RELF_ARMED           4
`define DN_RELF_RELEASED        5
`define DN_RELF_REFETCH         6
`define DN_RELF_RGEN            7
// one READ range: WQE slot, first PSN, last PSN, atomic
`define DN_RELR_SLOT            0
`define DN_RELR_FIRST           9
`define DN_RELR_LAST            33
`define DN_RELR_ATOMIC          57
`define DN_RELR_W               58
// QP word; B is the oldest unfinished READ or atomic, C the next
`define DN_RELQ_UNA             0
`define DN_RELQ_NEXT            24
`define DN_RELQ_RECOVER         48
`define DN_RELQ_RDPSN           72
`define DN_RELQ_DEADLINE        96
`define DN_RELQ_WAKE            120
`define DN_RELQ_RETRY_LEFT      144
`define DN_RELQ_RNR_LEFT        147
`define DN_RELQ_FLAGS           150
`define DN_RELQ_RETRY_CNT       158
`define DN_RELQ_RNR_RETRY       161
`define DN_RELQ_TIMEOUT         164
`define DN_RELQ_PMTU            169
`define DN_RELQ_PD              172
`define DN_RELQ_READS           188
`define DN_RELQ_READ_TAIL       198
`define DN_RELQ_B               207
`define DN_RELQ_C               265
`define DN_RELQ_W               323

// -----------------------------------------------------------------------------
// Builder: frame owner and request frame sent
// -----------------------------------------------------------------------------
// owner of a frame in the builder: response flag and cache slot
`define DN_BOWN_W               12
`define DN_BOWN_CSLOT           10:0
`define DN_BOWN_RESP            11
// sent: cache slot of a request frame whose last beat left
`define DN_SENT_W               11
// Transfer owners and host memory errors
// ============================================================================
// A transfer that belongs to one QP carries the QP in the top bits of its
// user field, and the DMA engine keeps it with the transfer's tag.
`define DN_RDUSER_QPV           23
`define DN_RDUSER_QPN           22:9
`define DN_WRUSER_QPV           19
`define DN_WRUSER_QPN           18:5

// host memory error notice, DMA to completion engine
`define DN_DMAERR_W             44
`define DN_DMAERR_CLIENT        2:0
`define DN_DMAERR_WRITE         3
`define DN_DMAERR_USER          27:4
`define DN_DMAERR_OWNER         29:28
`define DN_DMAERR_QPN           43:30
`define DN_DMAC_KEYRD           3'd0
`define DN_DMAC_CTXRD           3'd1
`define DN_DMAC_WQERD           3'd2
`define DN_DMAC_RSPRD           3'd3
`define DN_DMAC_PRD             3'd4
`define DN_DMAC_CTXWR           3'd0
`define DN_DMAC_RSPWR           3'd1
`define DN_DMAC_RELWR           3'd2
`define DN_DMAC_CQEWR           3'd3

// completion intake entry that stands for a QP error event
`define DN_CPL_OP_EVENT         8'hff

// owner of a failed transfer
`define DN_DMAO_FATAL           2'd0
`define DN_DMAO_QP              2'd1
`define DN_DMAO_CLIENT          2'd2

`endif
