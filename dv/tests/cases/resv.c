#include "tri_test.h"

/* Hart 0 holds a reservation while hart 1 or the host writes the word, and
 * the SC must fail. Writes to other words of the same bank or to the next
 * word must leave the reservation alone. */

#define TARGETS (WINDOW_BASE + 0xA000)
#define GO ((volatile uint32_t *)(WINDOW_BASE + 0xB004))
#define DONE ((volatile uint32_t *)(WINDOW_BASE + 0xB108))

enum writer {
    W_STORE = 1,
    W_AMO,
    W_SC,
    W_BYTE,
    W_HALF,
    W_HOST_WORD,
    W_HOST_BYTE,
    W_SAME_BANK,
    W_NEXT_WORD,
    W_LR_ONLY,
    W_COUNT
};

static volatile uint32_t *target(int scenario)
{
    return (volatile uint32_t *)(TARGETS + 256 * scenario);
}

static int expect_fail(int scenario)
{
    return scenario <= W_HOST_BYTE;
}

static void writer(int scenario)
{
    volatile uint32_t *a = target(scenario);
    switch (scenario) {
    case W_STORE:
        *a = 0x11;
        break;
    case W_AMO:
        amo_add(a, 1);
        break;
    case W_SC:
        (void)load_reserved(a);
        while (store_conditional(a, 0x33))
            (void)load_reserved(a);
        break;
    case W_BYTE:
        ((volatile uint8_t *)a)[2] = 0x44;
        break;
    case W_HALF:
        ((volatile uint16_t *)a)[1] = 0x5555;
        break;
    case W_SAME_BANK:
        a[32] = 0x66; /* 128 bytes on: same bank, next row */
        break;
    case W_NEXT_WORD:
        a[1] = 0x77;
        break;
    case W_LR_ONLY:
        (void)load_reserved(a);
        break;
    default:
        break;
    }
    fence();
}

static int hart0(void)
{
    int errors = 0;

    for (int s = 1; s < W_COUNT; s++) {
        volatile uint32_t *a = target(s);
        *a = 0x1000 + s;
        a[1] = 0;
        a[32] = 0;
    }
    fence();

    for (int s = 1; s < W_COUNT; s++) {
        volatile uint32_t *a = target(s);
        uint32_t fail;
        (void)load_reserved(a);
        if (s == W_HOST_WORD) {
            tb_request(ACT_HOST_WRITE32, (uint32_t)a, 0xABCD);
        } else if (s == W_HOST_BYTE) {
            tb_request(ACT_HOST_WRITE8, (uint32_t)a + 1, 0xEE);
        } else {
            *GO = s;
            while (*DONE != (uint32_t)s)
                ;
        }
        fail = store_conditional(a, 0x9000 + s);
        if (fail != (uint32_t)expect_fail(s))
            errors |= 1 << s;
    }

    /* LR A, SC B, SC A: the second SC fails */
    {
        volatile uint32_t *a = target(W_COUNT);
        volatile uint32_t *b = a + 64;
        *a = 1;
        *b = 2;
        fence();
        (void)load_reserved(a);
        if (store_conditional(b, 3) == 0)
            errors |= 1 << 20;
        if (store_conditional(a, 4) == 0)
            errors |= 1 << 21;
        if (*a != 1 || *b != 2)
            errors |= 1 << 22;
    }

    /* A plain LR/SC pair succeeds */
    {
        volatile uint32_t *a = target(W_COUNT) + 1;
        *a = 5;
        (void)load_reserved(a);
        if (store_conditional(a, 6) != 0 || *a != 6)
            errors |= 1 << 23;
    }
    *GO = 0xFF;
    return errors;
}

static int hart1(void)
{
    for (;;) {
        uint32_t s = *GO;
        if (s == 0xFF)
            return 0;
        if (s >= 1 && s < W_COUNT && *DONE != s) {
            writer(s);
            *DONE = s;
        }
    }
}

int main(uint32_t hart)
{
    if (hart == 0)
        return hart0();
    return hart1();
}
