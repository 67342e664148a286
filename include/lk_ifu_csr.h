/* langkawi-ifu: CSRs and fields decoded by the front end from its CSR write port */
#ifndef LK_IFU_CSR_H
#define LK_IFU_CSR_H

/* CSR numbers */
#define LK_CSR_SATP      0x180u
#define LK_CSR_PMPCFG0   0x3A0u
#define LK_CSR_PMPCFG2   0x3A2u
#define LK_CSR_PMPADDR0  0x3B0u
#define LK_CSR_PMPADDR(n) (LK_CSR_PMPADDR0 + (unsigned)(n))
#define LK_CSR_FECTL     0x7C0u

/* satp */
#define LK_SATP_MODE_SHIFT  60
#define LK_SATP_MODE_MASK   0xFull
#define LK_SATP_MODE_BARE   0x0ull
#define LK_SATP_MODE_SV39   0x8ull
#define LK_SATP_ASID_SHIFT  44
#define LK_SATP_ASID_MASK   0xFFFFull
#define LK_SATP_PPN_MASK    0xFFFFFFFFFFFull

/* pmpcfg: one byte per entry, eight entries per register */
#define LK_PMPCFG_R        0x01u
#define LK_PMPCFG_W        0x02u
#define LK_PMPCFG_X        0x04u
#define LK_PMPCFG_A_SHIFT  3
#define LK_PMPCFG_A_MASK   0x18u
#define LK_PMPCFG_A_OFF    0x00u
#define LK_PMPCFG_A_TOR    0x08u
#define LK_PMPCFG_A_NA4    0x10u
#define LK_PMPCFG_A_NAPOT  0x18u
#define LK_PMPCFG_L        0x80u
#define LK_PMP_ENTRIES     16

/* fectl: front-end control, reset value 0 */
#define LK_FECTL_PRED_OFF      (1ull << 0) /* every block falls through */
#define LK_FECTL_L0_OFF        (1ull << 1) /* L0 never hits */
#define LK_FECTL_DUAL_OFF      (1ull << 2) /* one block per prediction */
#define LK_FECTL_PREFETCH_OFF  (1ull << 3) /* no prefetch probes */

#endif
