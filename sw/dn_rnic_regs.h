/* ----------------------------------------------------------------------------
 * dn_rnic_regs.h
 * Register map and host structures for software
 * ---------------------------------------------------------------------------- */
#ifndef DN_RNIC_REGS_H
#define DN_RNIC_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets
 * ============================================================================ */
#define DN_REG_ID               0x00000u
#define DN_REG_CTRL             0x00004u
#define DN_REG_STATUS           0x00008u
#define DN_REG_QPC_BASE_LO      0x00010u
#define DN_REG_QPC_BASE_HI      0x00014u
#define DN_REG_MPT_BASE_LO      0x00018u
#define DN_REG_MPT_BASE_HI      0x0001cu
#define DN_REG_MTT_BASE_LO      0x00020u
#define DN_REG_MTT_BASE_HI      0x00024u
#define DN_REG_RRE_BASE_LO      0x00028u
#define DN_REG_RRE_BASE_HI      0x0002cu
#define DN_REG_EQ_BASE_LO       0x00030u
#define DN_REG_EQ_BASE_HI       0x00034u
#define DN_REG_EQ_CTRL          0x00038u
#define DN_REG_EQ_CI            0x0003cu
#define DN_REG_MAC_LO           0x00040u
#define DN_REG_MAC_HI           0x00044u
#define DN_REG_IPV4             0x00048u
#define DN_REG_IPV6(n)          (0x00050u + 4u * (n))
#define DN_REG_CLASS_WEIGHT(c)  (0x00060u + 4u * (c))
#define DN_REG_RESP_SHARE       0x00080u
#define DN_REG_QP_CELL_CAP      0x00084u
#define DN_REG_PASS_LIMIT       0x00088u
#define DN_REG_ACK_REQ_INTV     0x0008cu
#define DN_REG_TIMER_TICK       0x00090u
#define DN_REG_ACK_COALESCE     0x00094u
#define DN_REG_STAGE_LIMIT      0x0009cu
#define DN_REG_CLASS_LIMIT(c)   (0x000a0u + 4u * (c))
#define DN_REG_CMD_ARG(n)       (0x00100u + 4u * (n))
#define DN_REG_CMD_OP           0x00118u
#define DN_REG_CMD_STATUS       0x0011cu
#define DN_REG_COUNTER(n)       (0x00200u + 4u * (n))
#define DN_REG_DB_SQ            0x01000u
#define DN_REG_DB_RQ            0x01004u
#define DN_REG_DB_SRQ           0x01008u
#define DN_REG_DB_CQ            0x0100cu
#define DN_REG_DB_CQ_ARM        0x01010u
#define DN_REG_VECTOR(v)        (0x02000u + 16u * (v))

#define DN_ID_VALUE             0x444e0100u

/* ============================================================================
 * Register fields
 * ============================================================================ */
#define DN_CTRL_ENABLE          (1u << 0)
#define DN_STATUS_INIT_DONE     (1u << 0)
#define DN_STATUS_FATAL         (1u << 1)
#define DN_EQ_CTRL_LOG(n)       ((uint32_t)(n) & 0xfu)
#define DN_EQ_CTRL_VECTOR(v)    (((uint32_t)(v) & 0x3fu) << 4)
#define DN_EQ_CTRL_ENABLE       (1u << 16)
#define DN_CMD_STATUS_BUSY      (1u << 0)
#define DN_CMD_STATUS_CODE(r)   (((r) >> 8) & 0xffu)

#define DN_DOORBELL(qn, index)  (((uint32_t)(index) << 16) | ((uint32_t)(qn) & 0x3fffu))
#define DN_DB_ARM_SOLICITED     (1u << 14)

/* ============================================================================
 * Commands
 * ============================================================================ */
#define DN_CMD_QP_CREATE        1u
#define DN_CMD_QP_MODIFY        2u
#define DN_CMD_QP_DESTROY       3u
#define DN_CMD_KEY_INVALIDATE   4u
#define DN_CMD_CQ_CREATE        5u
#define DN_CMD_CQ_DESTROY       6u
#define DN_CMD_SRQ_CREATE       7u
#define DN_CMD_SRQ_DESTROY      8u

#define DN_CMDS_OK              0u
#define DN_CMDS_BAD_OP          1u
#define DN_CMDS_BAD_ARG         2u
#define DN_CMDS_HOST_ERR        3u
#define DN_CMDS_BUSY            4u

#define DN_MODIFY_SET_SQ_PSN    (1u << 8)
#define DN_MODIFY_SET_EPSN      (1u << 9)

/* ============================================================================
 * QP states
 * ============================================================================ */
#define DN_QPS_RESET            0u
#define DN_QPS_INIT             1u
#define DN_QPS_RTR              2u
#define DN_QPS_RTS              3u
#define DN_QPS_ERROR            6u

/* ============================================================================
 * Counters
 * ============================================================================ */
enum dn_counter {
    DN_CNT_TX_FRAMES       = 0,
    DN_CNT_RX_FRAMES       = 1,
    DN_CNT_RX_ICRC_DROP    = 2,
    DN_CNT_RX_MAC_DROP     = 3,
    DN_CNT_RX_NONROCE_DROP = 4,
    DN_CNT_RX_QP_DROP      = 5,
    DN_CNT_RX_PARK_DROP    = 6,
    DN_CNT_RX_DUP          = 7,
    DN_CNT_RX_SEQ_NAK      = 8,
    DN_CNT_RNR_NAK_SENT    = 9,
    DN_CNT_RETRANSMIT      = 10,
    DN_CNT_TIMEOUT         = 11,
    DN_CNT_CQ_OVERFLOW     = 12,
    DN_CNT_CQE             = 13,
    DN_CNT_INTERRUPT       = 14,
    DN_CNT_DMA_ERROR       = 15
};

/* ============================================================================
 * Host structures, little-endian
 * ============================================================================ */
struct dn_sge {
    uint64_t addr;
    uint32_t length;
    uint32_t lkey;
};

enum dn_wqe_op {
    DN_WOP_SEND      = 0,
    DN_WOP_SEND_IMM  = 1,
    DN_WOP_WRITE     = 2,
    DN_WOP_WRITE_IMM = 3,
    DN_WOP_READ      = 4,
    DN_WOP_CMP_SWAP  = 5,
    DN_WOP_FETCH_ADD = 6
};

#define DN_WQEF_SIGNALED        (1u << 0)
#define DN_WQEF_FENCE           (1u << 1)
#define DN_WQEF_SOLICITED       (1u << 2)

struct dn_send_wqe {
    uint8_t       op;
    uint8_t       flags;
    uint8_t       num_sge;
    uint8_t       reserved0;
    uint32_t      imm;
    uint64_t      raddr;
    uint32_t      rkey;
    uint32_t      reserved1;
    uint64_t      compare;
    uint64_t      swap_add;
    uint8_t       reserved2[24];
    struct dn_sge sge[4];
};

struct dn_recv_wqe {
    struct dn_sge sge[4];
};

#define DN_CQE_OP_RECV          0x80u
#define DN_CQE_OP_RECV_IMM      0x81u
#define DN_CQE_OP_RECV_WRITE_IMM 0x82u
#define DN_CQEF_SEND            (1u << 0)
#define DN_CQEF_IMM             (1u << 1)
#define DN_CQEF_SRQ             (1u << 2)

enum dn_cqe_status {
    DN_CQS_SUCCESS           = 0,
    DN_CQS_LOC_LEN_ERR       = 1,
    DN_CQS_LOC_QP_OP_ERR     = 2,
    DN_CQS_LOC_PROT_ERR      = 3,
    DN_CQS_WR_FLUSH_ERR      = 4,
    DN_CQS_BAD_RESP_ERR      = 5,
    DN_CQS_LOC_ACCESS_ERR    = 6,
    DN_CQS_REM_INV_REQ_ERR   = 7,
    DN_CQS_REM_ACCESS_ERR    = 8,
    DN_CQS_REM_OP_ERR        = 9,
    DN_CQS_RETRY_EXC_ERR     = 10,
    DN_CQS_RNR_RETRY_EXC_ERR = 11,
    DN_CQS_FATAL_ERR         = 12
};

struct dn_cqe {
    uint8_t  qpn[3];
    uint8_t  reserved0;
    uint8_t  opcode;
    uint8_t  status;
    uint16_t wqe_index;
    uint8_t  flags;
    uint8_t  reserved1[3];
    uint32_t byte_len;
    uint32_t imm;
    uint8_t  reserved2[4];
    uint8_t  srqn;
    uint8_t  reserved3[38];
    uint8_t  phase;
};

#define DN_CQE_PHASE            0x80u

#define DN_ACC_LOCAL_WRITE      (1u << 0)
#define DN_ACC_REM_READ         (1u << 1)
#define DN_ACC_REM_WRITE        (1u << 2)
#define DN_ACC_REM_ATOMIC       (1u << 3)
#define DN_ACC_VALID            (1u << 7)

struct dn_mpt {
    uint64_t base_va;
    uint64_t length;
    uint8_t  key_tag;
    uint8_t  access;
    uint8_t  page_2m;
    uint8_t  reserved0;
    uint16_t pd;
    uint16_t reserved1;
    uint32_t mtt_base;
    uint32_t reserved2;
};

#define DN_KEY(index, tag)      (((uint32_t)(index) << 8) | ((uint32_t)(tag) & 0xffu))
#define DN_MTT_VALID            1ull

#define DN_QPCF_IPV6            (1u << 0)
#define DN_QPCF_REM_WRITE       (1u << 1)
#define DN_QPCF_REM_READ        (1u << 2)
#define DN_QPCF_REM_ATOMIC      (1u << 3)
#define DN_QPCF_SRQ             (1u << 4)
#define DN_QPCF_RATE_LIMIT      (1u << 5)

#define DN_PMTU_1024            3u
#define DN_PMTU_2048            4u
#define DN_PMTU_4096            5u

struct dn_qp_context {
    uint64_t sq_base_log;
    uint64_t rq_base_log;
    uint8_t  dip[16];
    uint8_t  dmac[6];
    uint16_t udp_sport;
    uint8_t  dqpn[3];
    uint8_t  flags;
    uint8_t  pmtu;
    uint8_t  class_prefetch;
    uint8_t  tclass;
    uint8_t  hop_limit;
    uint16_t pkey;
    uint16_t scqn;
    uint16_t rcqn;
    uint8_t  srqn;
    uint8_t  retry;
    uint8_t  timeout;
    uint8_t  min_rnr;
    uint8_t  max_rd_atomic;
    uint8_t  slot_budget;
    uint16_t pd;
    uint16_t rate;
    /* requester segment */
    uint8_t  sq_psn[3];
    uint8_t  retry_left;
    uint8_t  una_psn[3];
    uint8_t  rd_outstanding;
    uint16_t sq_fetch;
    uint16_t sq_retire;
    uint8_t  rd_resp_psn[3];
    uint8_t  req_flags;
    uint32_t tokens;
    uint16_t sq_send;
    uint8_t  reserved0[10];
    /* responder segment */
    uint8_t  epsn[3];
    uint8_t  state;
    uint8_t  msn[3];
    uint8_t  rre_index;
    uint16_t rcv_wqe;
    uint8_t  resp_flags;
    uint8_t  ack_count;
    uint8_t  ack_psn[3];
    uint8_t  reserved1;
    uint32_t rcv_offset;
    uint32_t wr_va_lo;
    uint32_t wr_va_hi;
    uint32_t wr_rkey;
};

struct dn_eqe {
    uint8_t  type;
    uint8_t  syndrome;
    uint8_t  reserved0[2];
    uint8_t  number[3];
    uint8_t  reserved1[8];
    uint8_t  phase;
};

#define DN_EV_CQ_ERROR          1u
#define DN_EV_QP_ERROR          2u
#define DN_EV_FATAL             3u

_Static_assert(sizeof(struct dn_send_wqe) == 128, "send WQE size");
_Static_assert(sizeof(struct dn_recv_wqe) == 64, "receive WQE size");
_Static_assert(sizeof(struct dn_cqe) == 64, "CQE size");
_Static_assert(sizeof(struct dn_mpt) == 32, "MPT entry size");
_Static_assert(sizeof(struct dn_qp_context) == 128, "QP context size");
_Static_assert(sizeof(struct dn_eqe) == 16, "EQE size");

#endif
