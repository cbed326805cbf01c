#ifndef SVL2_REGS_H
#define SVL2_REGS_H

#define SVL2_ID                 0x000u
#define SVL2_CONFIG             0x004u
#define SVL2_STATUS             0x008u
#define SVL2_IRQ_ENABLE         0x010u
#define SVL2_ERR_STATUS         0x014u
#define SVL2_ERR_ADDR_LO        0x018u
#define SVL2_ERR_ADDR_HI        0x01Cu
#define SVL2_ECC_CORR_COUNT     0x020u
#define SVL2_FAILED_WR_CLEAR    0x024u
#define SVL2_SCRUB_DROP_COUNT   0x028u
#define SVL2_ECC_INJECT         0x02Cu
#define SVL2_CMO_CTRL           0x030u
#define SVL2_CMO_ADDR_LO        0x034u
#define SVL2_CMO_ADDR_HI        0x038u
#define SVL2_CMO_STATUS         0x03Cu
#define SVL2_PORT_PART(c)       (0x040u + 4u * (c))
#define SVL2_PORT_WEIGHT(c)     (0x060u + 4u * (c))
#define SVL2_PART_WAYS(p)       (0x100u + 4u * (p))
#define SVL2_PART_MSHR(p)       (0x120u + 4u * (p))
#define SVL2_PART_BW(p)         (0x140u + 4u * (p))
#define SVL2_PART_OCC(p)        (0x180u + 4u * (p))
#define SVL2_PART_MISS(p)       (0x1A0u + 4u * (p))
#define SVL2_PART_BW_STALL(p)   (0x1C0u + 4u * (p))
#define SVL2_PART_RETRY(p)      (0x1E0u + 4u * (p))

#define SVL2_ID_VALUE           0x53564C32u
#define SVL2_PORT_IO            4u
#define SVL2_NUM_PARTS          8u

#define SVL2_STATUS_INIT_DONE   (1u << 0)

#define SVL2_ERR_TYPE(v)        ((v) & 0x7u)
#define SVL2_ERR_VALID          (1u << 8)
#define SVL2_ERR_STICKY(t)      (1u << (16 + (t)))
#define SVL2_ERR_ECC_UNCORR     1u
#define SVL2_ERR_FILL_SLVERR    2u
#define SVL2_ERR_FILL_DECERR    3u
#define SVL2_ERR_WB_RESP        4u
#define SVL2_ERR_WB_POISON      5u
#define SVL2_ERR_FAILED_WR_OVF  6u
#define SVL2_ERR_CMO            7u

#define SVL2_ECC_INJECT_ARM     (1u << 0)
#define SVL2_ECC_INJECT_TWO     (1u << 1)
#define SVL2_ECC_INJECT_CHECK   (1u << 2)
#define SVL2_ECC_INJECT_VALUE(bank, word, bit) \
  ((((bank) & 0x1u) << 3) | (((word) & 0x7u) << 4) | (((bit) & 0x3Fu) << 8))

#define SVL2_CMO_OP_CLEAN       0u
#define SVL2_CMO_OP_INV         1u
#define SVL2_CMO_OP_CLEAN_INV   2u
#define SVL2_CMO_BY_ADDR        0u
#define SVL2_CMO_BY_SET_WAY     1u
#define SVL2_CMO_BY_ALL         2u
#define SVL2_CMO_CTRL_VALUE(op, by, part) \
  (((op) & 0x3u) | (((by) & 0x3u) << 2) | (((part) & 0x7u) << 4))
#define SVL2_CMO_SET_WAY(bank, set, way) \
  (((set) & 0xFFFFu) | (((way) & 0xFFu) << 16) | (((bank) & 0x1u) << 24))
#define SVL2_CMO_STATUS_BUSY    (1u << 0)
#define SVL2_CMO_STATUS_DONE    (1u << 1)
#define SVL2_CMO_STATUS_ERROR   (1u << 2)

#define SVL2_PART_MSHR_VALUE(min, max)  (((min) & 0xFFu) | (((max) & 0xFFu) << 8))
#define SVL2_PART_BW_VALUE(tokens, burst) \
  (((tokens) & 0x1FFu) | (((burst) & 0xFFFFu) << 16))

#endif
