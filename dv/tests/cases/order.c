#include "tri_test.h"

#define AREA (WINDOW_BASE + 0x8000)
#define WORDS 64
#define ROUNDS 4

static uint32_t next(uint32_t x)
{
    return x * 1664525u + 1013904223u;
}

/* Every access is checked against a private shadow, so a reordered or lost
 * request of this hart shows up as a wrong load. */
int main(uint32_t hart)
{
    volatile uint32_t *word = (volatile uint32_t *)(AREA + hart * 4 * WORDS);
    volatile uint16_t *half = (volatile uint16_t *)word;
    volatile uint8_t *byte = (volatile uint8_t *)word;
    uint32_t shadow[WORDS];
    uint32_t x = hart * 0x01000193u + 1;
    uint32_t errors = 0;

    for (int j = 0; j < WORDS; j++) {
        x = next(x);
        word[j] = x;
        shadow[j] = x;
    }

    for (int round = 0; round < ROUNDS; round++) {
        for (int j = 0; j < WORDS; j++) {
            uint32_t lane, value;
            x = next(x);
            switch (x >> 30) {
            case 0:
                word[j] = x;
                shadow[j] = x;
                if (word[j] != shadow[j])
                    errors++;
                break;
            case 1:
                word[j] = x;
                word[j] = x ^ 0xFFFF;
                shadow[j] = x ^ 0xFFFF;
                if (word[j] != shadow[j])
                    errors++;
                break;
            case 2:
                lane = x & 3;
                value = (x >> 8) & 0xFF;
                byte[4 * j + lane] = value;
                shadow[j] = (shadow[j] & ~(0xFFu << (8 * lane))) | (value << (8 * lane));
                if (word[j] != shadow[j])
                    errors++;
                break;
            default:
                lane = (x >> 4) & 1;
                value = (x >> 12) & 0xFFFF;
                half[2 * j + lane] = value;
                shadow[j] = (shadow[j] & ~(0xFFFFu << (16 * lane))) | (value << (16 * lane));
                if (word[j] != shadow[j])
                    errors++;
                break;
            }
        }
        /* Two loads to different banks in flight, compared late */
        for (int j = 0; j + 9 < WORDS; j++) {
            uint32_t a = word[j];
            uint32_t b = word[j + 9];
            if (a != shadow[j] || b != shadow[j + 9])
                errors++;
        }
    }
    fence();
    return errors;
}
