/* Sv39 paged code in S-mode through 1 GiB, 2 MiB and 4 KiB pages, with an ASID switch */
#include "lib.h"

#define RAM_BASE 0x80000000ull

/* fixed by sw/link.ld */
#define PT_BASE 0x80040000ull
#define PAGE1_PA 0x80030000ull
#define PAGE0_PA 0x80031000ull
#define ALT_PA 0x80032000ull
#define MEGA_PA 0x80200000ull

#define PTE_V 0x01
#define PTE_R 0x02
#define PTE_W 0x04
#define PTE_X 0x08
#define PTE_G 0x20
#define PTE_A 0x40
#define PTE_D 0x80
#define PTE(pa, flags) ((((uint64_t)(pa)) >> 12) << 10 | (flags))
#define TABLE(index) (PT_BASE + 0x1000ull * (index))

#define ROOT_A 0
#define ROOT_B 1
#define MID_CODE_A 2
#define MID_CODE_B 3
#define MID_RAM 4
#define LEAF_A 5
#define LEAF_B 6

#define ASID_A 5ull
#define ASID_B 6ull
#define SATP_SV39 (8ull << 60)
#define SATP(root, asid) (SATP_SV39 | ((asid) << 44) | (TABLE(root) >> 12))

/* Virtual map, the same in both roots except for the second 4 KiB code page:
   VA 0x0000_0000 1 GiB RWX  -> PA 0x8000_0000 (alias of the whole image)
   VA 0x4000_0000 2 MiB RX   -> PA 0x8020_0000 (S-mode main code)
   VA 0x4060_0000 4 KiB RX   -> PA 0x8003_1000
   VA 0x4060_1000 4 KiB RX   -> PA 0x8003_0000 (root A) or 0x8003_2000 (root B)
   VA 0x8000_0000 2 MiB RW   -> PA 0x8000_0000 (data and stack)
   Root A also holds three entries that must fault and are never fetched from, for the
   L2 TLB model's test: a misaligned 2 MiB leaf at VA 0x4020_0000, a leaf without A at
   VA 0x4060_2000, and a W-without-R entry at VA 0x4040_0000 that would otherwise read as a
   pointer to a valid table. */
#define LEAF_RX (PTE_V | PTE_R | PTE_X | PTE_A)
#define LEAF_RW (PTE_V | PTE_R | PTE_W | PTE_A | PTE_D)
#define LEAF_RWX (LEAF_RW | PTE_X)

__attribute__((section(".vm_pt"), aligned(4096))) const uint64_t vm_tables[7][512] = {
    [ROOT_A] = {[0] = PTE(RAM_BASE, LEAF_RWX | PTE_G),
                [1] = PTE(TABLE(MID_CODE_A), PTE_V),
                [2] = PTE(TABLE(MID_RAM), PTE_V)},
    [ROOT_B] = {[0] = PTE(RAM_BASE, LEAF_RWX | PTE_G),
                [1] = PTE(TABLE(MID_CODE_B), PTE_V),
                [2] = PTE(TABLE(MID_RAM), PTE_V)},
    [MID_CODE_A] = {[0] = PTE(MEGA_PA, LEAF_RX),
                    [1] = PTE(MEGA_PA + 0x1000, LEAF_RX),
                    [2] = PTE(TABLE(LEAF_A), PTE_V | PTE_W),
                    [3] = PTE(TABLE(LEAF_A), PTE_V)},
    [MID_CODE_B] = {[0] = PTE(MEGA_PA, LEAF_RX), [3] = PTE(TABLE(LEAF_B), PTE_V)},
    [MID_RAM] = {[0] = PTE(RAM_BASE, LEAF_RW)},
    [LEAF_A] = {[0] = PTE(PAGE0_PA, LEAF_RX),
                [1] = PTE(PAGE1_PA, LEAF_RX),
                [2] = PTE(PAGE0_PA, PTE_V | PTE_R | PTE_X)},
    [LEAF_B] = {[0] = PTE(PAGE0_PA, LEAF_RX), [1] = PTE(ALT_PA, LEAF_RX)},
};

/* vm_cross ends page 0 with the low half of "addi a0, a0, 7"; page 1 holds the high half
   under root A and the high half of "addi a0, a0, 9" under root B, so it returns 15 or 18 */
#define ADDI_A0(imm) (((imm) << 20) | (10 << 15) | (10 << 7) | 0x13)
#define STR2(x) #x
#define STR(x) STR2(x)

__asm__(
    "  .section .vm_page0, \"ax\"\n"
    "  .option push\n"
    "  .option rvc\n"
    "  .option norelax\n"
    "  .globl vm_small_loop\n"
    "vm_small_loop:\n"
    "  mv a1, a0\n"
    "  li a0, 0\n"
    "1:\n"
    "  add a0, a0, a1\n"
    "  addi a1, a1, -1\n"
    "  bnez a1, 1b\n"
    "  ret\n"
    "  .org 0xff8\n"
    "  .globl vm_cross\n"
    "vm_cross:\n"
    "  c.li a0, 0\n"
    "  c.addi a0, 5\n"
    "  c.addi a0, 1\n"
    "  .2byte (" STR(ADDI_A0(7)) ") & 0xffff\n"
    "  .section .vm_page1, \"ax\"\n"
    "  .2byte (" STR(ADDI_A0(7)) ") >> 16\n"
    "  c.addi a0, 2\n"
    "  ret\n"
    "  .section .vm_alt, \"ax\"\n"
    "  .2byte (" STR(ADDI_A0(9)) ") >> 16\n"
    "  c.addi a0, 3\n"
    "  ret\n"
    "  .option pop\n"
    "  .text\n");

#define CROSS_A 15
#define CROSS_B 18
#define CROSS_CALLS 40
#define WORDS 160
#define CHECK_ROUNDS 8
#define MIX_ROUNDS 300
#ifdef LK_LONG
#define PASSES 7
#else
#define PASSES 1
#endif

uint64_t vm_small_loop(uint64_t count);
uint64_t vm_cross(void);

static uint32_t words[WORDS];
static uint64_t expected_checksum;
static uint64_t expected_mix;

#define CHECKSUM_BODY                                       \
  {                                                         \
    uint64_t sum = seed;                                    \
    for (int i = 0; i < WORDS; i++) {                       \
      uint32_t w = data[i];                                 \
      sum = (sum << 3 | sum >> 61) ^ w;                     \
      if (w & 0x10) sum += i;                               \
    }                                                       \
    return sum;                                             \
  }

__attribute__((noinline)) static uint64_t m_checksum(const uint32_t *data, uint64_t seed) CHECKSUM_BODY

__attribute__((noinline, section(".vm_mega"))) static uint64_t s_checksum(const uint32_t *data, uint64_t seed)
    CHECKSUM_BODY

__attribute__((section(".vm_mega"))) static void s_set_satp(uint64_t value) {
  __asm__ volatile("csrw satp, %0" : : "r"(value) : "memory");
}

/* The rate marker of this kernel, in S-mode code because lk_rate_marker is not mapped executable */
__attribute__((noinline, noipa, section(".vm_mega"))) void vm_rate_marker(void) {
  __asm__ volatile("" : : : "memory");
}

__attribute__((section(".vm_mega"), noreturn)) void s_main(void) {
  uint64_t checksum = 0;
  uint64_t cross_a = 0;
  uint64_t cross_b = 0;
  uint64_t small = 0;
  uint64_t (*alias_mix)(uint64_t, uint64_t) = (uint64_t(*)(uint64_t, uint64_t))((uintptr_t)&lk_mix - RAM_BASE);
  uint64_t fail = 0;

  for (int pass = 0; pass < PASSES; pass++) {
    for (uint64_t round = 0; round < CHECK_ROUNDS; round++) checksum += s_checksum(words, round);
    for (int i = 0; i < CROSS_CALLS; i++) cross_a += vm_cross();
    small += vm_small_loop(100);
    if (alias_mix(7, MIX_ROUNDS) != expected_mix) fail |= 1;

    /* same virtual page 1, new physical page under another ASID */
    s_set_satp(SATP(ROOT_B, ASID_B));
    __asm__ volatile("sfence.vma zero, zero" : : : "memory");
    for (int i = 0; i < CROSS_CALLS; i++) cross_b += vm_cross();

    s_set_satp(SATP(ROOT_A, ASID_A));
    __asm__ volatile("sfence.vma zero, %0" : : "r"(ASID_B) : "memory");
    cross_a += vm_cross();
    if (pass == 0) vm_rate_marker();
  }

  if (checksum != expected_checksum * PASSES) fail |= 2;
  if (cross_a != CROSS_A * (CROSS_CALLS + 1) * PASSES) fail |= 4;
  if (cross_b != CROSS_B * CROSS_CALLS * PASSES) fail |= 8;
  if (small != 5050 * PASSES) fail |= 16;

  register uint64_t code __asm__("a0") = fail;
  register uint64_t number __asm__("a7") = LK_SYS_EXIT;
  __asm__ volatile("ecall" : : "r"(code), "r"(number) : "memory");
  for (;;) {
  }
}

int main(void) {
  uint64_t seed = 0xfeedface12345ull;

  if ((uintptr_t)vm_tables != PT_BASE) return 100;
  for (int i = 0; i < WORDS; i++) words[i] = (uint32_t)lk_rand(&seed);
  for (uint64_t round = 0; round < CHECK_ROUNDS; round++) expected_checksum += m_checksum(words, round);
  expected_mix = lk_mix(7, MIX_ROUNDS);

  /* one NAPOT region over everything, then Sv39 and S-mode */
  LK_CSR_WRITE(pmpaddr0, ~0ull);
  LK_CSR_WRITE(pmpcfg0, 0x1f);
  LK_CSR_WRITE(satp, SATP(ROOT_A, ASID_A));
  __asm__ volatile("sfence.vma zero, zero" : : : "memory");
  LK_CSR_WRITE(mepc, (uintptr_t)&s_main);
  __asm__ volatile("csrc mstatus, %0\n\tcsrs mstatus, %1\n\tmret" : : "r"(3ull << 11), "r"(1ull << 11) : "memory");
  return 101;
}
