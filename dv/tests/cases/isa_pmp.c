/* ============================================================================
 * isa_pmp.c : PMP address modes, priority, locking and U-mode faults
 * ============================================================================
 * spike-harts: 0 */

#include "jv_test.h"

/* PMP configuration fields */
#define PMP_R      0x01
#define PMP_W      0x02
#define PMP_X      0x04
#define PMP_OFF    0x00
#define PMP_TOR    0x08
#define PMP_NA4    0x10
#define PMP_NAPOT  0x18
#define PMP_L      0x80

/* Probe kinds */
#define LOAD_D     1
#define STORE_D    2
#define FETCH      3
#define LOAD_W     4
#define STORE_W    5

#define PASSED     0xff
#define TCM(o)     (JV_TCM_BASE + (o))

static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static volatile uint64_t trap_count;
uint64_t user_resume;

/* Assembly helpers: probes in M mode and a round trip through U mode */
extern uint64_t probe_m(uint64_t kind, uint64_t addr);
extern void run_user(uint64_t kind, uint64_t addr);
extern char gadget_page[];

asm(".text\n"
    "  .globl probe_m\n"
    "probe_m:\n"
    "  li   t0, 1\n"
    "  beq  a0, t0, 1f\n"
    "  li   t0, 2\n"
    "  beq  a0, t0, 2f\n"
    "  li   t0, 4\n"
    "  beq  a0, t0, 4f\n"
    "  li   t0, 5\n"
    "  beq  a0, t0, 5f\n"
    "  mv   t1, ra\n"
    "  jalr ra, 0(a1)\n"
    "  mv   ra, t1\n"
    "  ret\n"
    "1: ld  a0, 0(a1)\n"
    "  ret\n"
    "2: sd  a1, 0(a1)\n"
    "  ret\n"
    "4: lw  a0, 0(a1)\n"
    "  ret\n"
    "5: sw  a1, 0(a1)\n"
    "  ret\n"
    "\n"
    "  .globl run_user\n"
    "run_user:\n"
    "  la   t0, 1f\n"
    "  la   t1, user_resume\n"
    "  sd   t0, 0(t1)\n"
    "  la   t0, user_access\n"
    "  csrw mepc, t0\n"
    "  li   t0, 0x1800\n"
    "  csrc mstatus, t0\n"
    "  mret\n"
    "1: ret\n"
    "\n"
    "user_access:\n"
    "  li   t0, 1\n"
    "  beq  a0, t0, 1f\n"
    "  li   t0, 2\n"
    "  beq  a0, t0, 2f\n"
    "  li   t0, 4\n"
    "  beq  a0, t0, 4f\n"
    "  li   t0, 5\n"
    "  beq  a0, t0, 5f\n"
    "  jr   a1\n"
    "1: ld  t1, 0(a1)\n"
    "  ecall\n"
    "2: sd  a0, 0(a1)\n"
    "  ecall\n"
    "4: lw  t1, 0(a1)\n"
    "  ecall\n"
    "5: sw  a0, 0(a1)\n"
    "  ecall\n"
    "\n"
    "  .balign 4096\n"
    "  .globl gadget_page\n"
    "gadget_page:\n"
    "  ecall\n"
    "  ret\n"
    "  .balign 1024\n"
    "  ecall\n"
    "  ret\n"
    "  .balign 1024\n"
    "  ecall\n"
    "  ret\n"
    "  .balign 1024\n"
    "  ecall\n"
    "  ret\n"
    "  .balign 4096\n");

uint64_t jv_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint64_t from_user = ((read_csr(mstatus) >> 11) & 3) == 0;
  last_cause = cause;
  last_tval = tval;
  trap_count++;
  if (from_user) {
    set_csr(mstatus, 3ul << 11);
    return user_resume;
  }
  if (cause == CAUSE_FETCH_ACCESS) {
    return regs[1];
  }
  return epc + 4;
}

/* Runs one probe and returns the trap cause, PASSED when it did not trap.
   A gadget ends a fetch probe with ecall, which counts as a pass. */
static uint64_t probe(int user, uint64_t kind, uint64_t addr)
{
  uint64_t before = trap_count;
  uint64_t access_cause;
  if (user) {
    run_user(kind, addr);
    if (trap_count != before + 1) {
      jv_exit(0x80);
    }
    if (last_cause == CAUSE_USER_ECALL) {
      return PASSED;
    }
  } else {
    probe_m(kind, addr);
    if (trap_count == before || last_cause == CAUSE_MACHINE_ECALL) {
      return PASSED;
    }
  }

  /* The fault must name the probed address, unless the user code itself
     could not be fetched */
  access_cause = kind == FETCH ? CAUSE_FETCH_ACCESS
               : (kind == LOAD_D || kind == LOAD_W) ? CAUSE_LOAD_ACCESS
               : CAUSE_STORE_ACCESS;
  if (last_cause == access_cause && last_tval != addr) {
    jv_exit(0x81);
  }
  return last_cause;
}

#define EXPECT(user, kind, addr, result, code) \
  JV_CHECK(probe((user), (kind), (addr)) == (result), (code))

static uint64_t napot(uint64_t base, uint64_t size)
{
  return (base >> 2) | ((size >> 3) - 1);
}

static void set_cfg(int entry, uint64_t cfg)
{
  uint64_t value = read_csr(pmpcfg0);
  value &= ~(0xfful << (8 * entry));
  value |= cfg << (8 * entry);
  write_csr(pmpcfg0, value);
}

static const uint16_t probed[] = {
    0x0000, 0x0008, 0x07f8, 0x0800, 0x0ff8, 0x1000, 0x1800, 0x1ff8, 0x2000, 0x2008,
    0x3000, 0x4000, 0x4ff8, 0x5000, 0x5008, 0x5010, 0x6000, 0x6ff8, 0x7000};

int main(uint64_t hart)
{
  uint64_t code = (uint64_t)gadget_page;
  uint64_t value;

  /* Probed words start as known values, because the TCM is not reset and
     loaded values reach the trace */
  for (unsigned i = 0; i < sizeof(probed) / sizeof(probed[0]); i++) {
    *JV_TCM(uint64_t, (uint64_t)probed[i]) = probed[i];
  }

  /* Every entry OFF: M mode reaches everything, U mode nothing */
  write_csr(pmpcfg0, 0);
  EXPECT(0, LOAD_D, TCM(0x0000), PASSED, 1);
  EXPECT(0, STORE_D, TCM(0x0008), PASSED, 2);
  EXPECT(0, FETCH, code, PASSED, 3);
  EXPECT(1, LOAD_D, TCM(0x0000), CAUSE_FETCH_ACCESS, 4);

  /* Entry 7 NAPOT over the program, read and execute */
  write_csr(pmpaddr7, napot(JV_DRAM_BASE, 0x100000));
  set_cfg(7, PMP_NAPOT | PMP_R | PMP_X);
  EXPECT(1, FETCH, code, PASSED, 5);
  EXPECT(1, LOAD_D, code, PASSED, 6);
  EXPECT(1, STORE_D, code, CAUSE_STORE_ACCESS, 7);
  EXPECT(1, LOAD_D, TCM(0x0000), CAUSE_LOAD_ACCESS, 8);
  EXPECT(1, STORE_D, TCM(0x0000), CAUSE_STORE_ACCESS, 9);

  /* TOR: entry 0 below TCM+0x1000 read only, entry 1 up to TCM+0x2004 read-write */
  write_csr(pmpaddr0, TCM(0x1000) >> 2);
  write_csr(pmpaddr1, TCM(0x2004) >> 2);
  set_cfg(0, PMP_TOR | PMP_R);
  set_cfg(1, PMP_TOR | PMP_R | PMP_W);
  EXPECT(1, LOAD_D, TCM(0x0ff8), PASSED, 10);
  EXPECT(1, STORE_D, TCM(0x0ff8), CAUSE_STORE_ACCESS, 11);
  EXPECT(1, STORE_D, TCM(0x1000), PASSED, 12);
  EXPECT(1, LOAD_D, TCM(0x1ff8), PASSED, 13);
  EXPECT(1, STORE_W, TCM(0x2000), PASSED, 14);
  EXPECT(1, LOAD_W, TCM(0x2004), CAUSE_LOAD_ACCESS, 15);
  /* The doubleword straddles the top of entry 1, a partial match fails */
  EXPECT(1, LOAD_D, TCM(0x2000), CAUSE_LOAD_ACCESS, 16);
  EXPECT(1, FETCH, TCM(0x1000), CAUSE_FETCH_ACCESS, 17);

  /* TOR takes its base from the entry below even when that entry is OFF,
     and a top at or below the base matches nothing */
  set_cfg(1, PMP_OFF);
  write_csr(pmpaddr2, TCM(0x1800) >> 2);
  set_cfg(2, PMP_TOR | PMP_R | PMP_W);
  EXPECT(1, LOAD_D, TCM(0x1800), CAUSE_LOAD_ACCESS, 18);
  write_csr(pmpaddr2, TCM(0x2800) >> 2);
  EXPECT(1, STORE_D, TCM(0x2008), PASSED, 19);
  EXPECT(1, STORE_D, TCM(0x2000), CAUSE_STORE_ACCESS, 25);
  EXPECT(1, LOAD_W, TCM(0x2004), PASSED, 26);
  set_cfg(2, PMP_OFF);

  /* NA4: one word, a doubleword over it is a partial match */
  write_csr(pmpaddr2, TCM(0x3000) >> 2);
  set_cfg(2, PMP_NA4 | PMP_R | PMP_W);
  EXPECT(1, STORE_W, TCM(0x3000), PASSED, 20);
  EXPECT(1, LOAD_W, TCM(0x3000), PASSED, 21);
  EXPECT(1, LOAD_W, TCM(0x3004), CAUSE_LOAD_ACCESS, 22);
  EXPECT(1, LOAD_D, TCM(0x3000), CAUSE_LOAD_ACCESS, 23);
  value = read_csr(pmpaddr2);
  JV_CHECK(value == (TCM(0x3000) >> 2), 24);

  /* NAPOT of 4 KiB read only, and of 8 bytes read-write */
  write_csr(pmpaddr3, napot(TCM(0x4000), 0x1000));
  set_cfg(3, PMP_NAPOT | PMP_R);
  write_csr(pmpaddr4, napot(TCM(0x5008), 8));
  set_cfg(4, PMP_NAPOT | PMP_R | PMP_W);
  EXPECT(1, LOAD_D, TCM(0x4000), PASSED, 30);
  EXPECT(1, LOAD_D, TCM(0x4ff8), PASSED, 31);
  EXPECT(1, STORE_D, TCM(0x4000), CAUSE_STORE_ACCESS, 32);
  EXPECT(1, LOAD_D, TCM(0x5000), CAUSE_LOAD_ACCESS, 33);
  EXPECT(1, STORE_D, TCM(0x5008), PASSED, 34);
  EXPECT(1, LOAD_D, TCM(0x5010), CAUSE_LOAD_ACCESS, 35);

  /* Priority: entry 5 makes TCM+0x6000 to +0x7fff read-write, but the lower
     entry 3, moved over +0x6000 to +0x6fff, keeps that half read only */
  write_csr(pmpaddr5, napot(TCM(0x6000), 0x2000));
  set_cfg(5, PMP_NAPOT | PMP_R | PMP_W);
  write_csr(pmpaddr3, napot(TCM(0x6000), 0x1000));
  EXPECT(1, STORE_D, TCM(0x6ff8), CAUSE_STORE_ACCESS, 40);
  EXPECT(1, STORE_D, TCM(0x7000), PASSED, 41);
  EXPECT(1, LOAD_D, TCM(0x6000), PASSED, 42);
  EXPECT(1, LOAD_D, TCM(0x4000), CAUSE_LOAD_ACCESS, 43);

  /* U-mode fetch: the upper half of the gadget page loses execute */
  write_csr(pmpaddr6, napot(code + 0x800, 0x800));
  set_cfg(6, PMP_NAPOT | PMP_R);
  EXPECT(1, FETCH, code, PASSED, 50);
  EXPECT(1, FETCH, code + 0x400, PASSED, 51);
  EXPECT(1, FETCH, code + 0x800, CAUSE_FETCH_ACCESS, 52);
  EXPECT(1, FETCH, code + 0xc00, CAUSE_FETCH_ACCESS, 53);
  EXPECT(1, LOAD_D, code + 0x800, PASSED, 54);
  /* M mode is not bound by unlocked entries */
  EXPECT(0, FETCH, code + 0xc00, PASSED, 55);
  EXPECT(0, STORE_D, TCM(0x4000), PASSED, 56);

  /* Locked entries apply to M mode and ignore writes */
  set_cfg(6, PMP_NAPOT | PMP_R | PMP_L);
  EXPECT(0, FETCH, code + 0xc00, CAUSE_FETCH_ACCESS, 60);
  EXPECT(0, FETCH, code + 0x400, PASSED, 61);
  EXPECT(0, LOAD_D, code + 0x800, PASSED, 62);
  set_cfg(4, PMP_NAPOT | PMP_R | PMP_L);
  EXPECT(0, STORE_D, TCM(0x5008), CAUSE_STORE_ACCESS, 63);
  EXPECT(0, LOAD_D, TCM(0x5008), PASSED, 64);
  EXPECT(0, STORE_D, TCM(0x5010), PASSED, 65);
  write_csr(pmpaddr4, napot(TCM(0x5010), 8));
  set_cfg(4, PMP_NAPOT | PMP_R | PMP_W);
  EXPECT(0, STORE_D, TCM(0x5008), CAUSE_STORE_ACCESS, 66);
  JV_CHECK(read_csr(pmpaddr4) == napot(TCM(0x5008), 8), 67);

  /* A locked TOR entry also locks the address of the entry below it */
  write_csr(pmpaddr0, TCM(0x0800) >> 2);
  write_csr(pmpaddr1, TCM(0x1000) >> 2);
  set_cfg(1, PMP_TOR | PMP_R | PMP_L);
  EXPECT(0, STORE_D, TCM(0x0800), CAUSE_STORE_ACCESS, 70);
  EXPECT(0, STORE_D, TCM(0x0ff8), CAUSE_STORE_ACCESS, 71);
  EXPECT(0, STORE_D, TCM(0x1000), PASSED, 72);
  write_csr(pmpaddr0, TCM(0x0c00) >> 2);
  JV_CHECK(read_csr(pmpaddr0) == (TCM(0x0800) >> 2), 73);
  EXPECT(0, STORE_D, TCM(0x0800), CAUSE_STORE_ACCESS, 74);
  EXPECT(0, STORE_D, TCM(0x07f8), PASSED, 75);
  /* Entry 0 itself is not locked: U mode below TCM+0x800 is read only */
  EXPECT(1, LOAD_D, TCM(0x0000), PASSED, 76);
  EXPECT(1, STORE_D, TCM(0x0000), CAUSE_STORE_ACCESS, 77);

  return 0;
}
