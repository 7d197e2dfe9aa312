#include "imb_dem_route.h"

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#define LINE_CHARS 4096
#define PAIRS_MAX  256u

static int parse_pairs(char *rest, imb_dem_pair_t *pairs, unsigned *count)
{
    long numbers[2 * PAIRS_MAX];
    unsigned total = 0u;
    char *token;

    for (token = strtok(rest, " \t\r\n"); token; token = strtok(NULL, " \t\r\n")) {
        char *end;

        if (total == 2u * PAIRS_MAX)
            return -1;
        numbers[total] = strtol(token, &end, 10);
        if (*end || numbers[total] < 0 || numbers[total] > 255)
            return -1;
        total++;
    }
    if (total % 2u)
        return -1;
    for (unsigned p = 0u; p < total / 2u; p++) {
        pairs[p].lane = (uint8_t)numbers[2u * p];
        pairs[p].column = (uint8_t)numbers[2u * p + 1u];
    }
    *count = total / 2u;
    return 0;
}

static void print_route(unsigned z_max, const imb_dem_pair_t *pairs, unsigned count)
{
    uint32_t words[IMB_DEM_SETTING_WORDS_MAX];
    uint8_t source[IMB_DEM_LANES_MAX];
    uint64_t mask;

    if (imb_dem_route(z_max, pairs, count, words, &mask) < 0) {
        puts("error");
        return;
    }
    for (unsigned w = 0u; w < imb_dem_setting_words(z_max); w++)
        printf("%08lx ", (unsigned long)words[w]);
    printf("%016llx", (unsigned long long)mask);
    imb_dem_apply(z_max, words, source);
    for (unsigned lane = 0u; lane < z_max; lane++)
        printf(" %x", (unsigned)source[lane]);
    putchar('\n');
}

static void print_split(unsigned z_max, const imb_dem_pair_t *edges, unsigned count)
{
    uint8_t slot[PAIRS_MAX];

    if (imb_dem_split_row(z_max, edges, count, slot) < 0) {
        puts("error");
        return;
    }
    for (unsigned e = 0u; e < count; e++)
        printf(e ? " %u" : "%u", (unsigned)slot[e]);
    putchar('\n');
}

int main(int argc, char **argv)
{
    char line[LINE_CHARS];
    imb_dem_pair_t pairs[PAIRS_MAX];
    unsigned row = 0u;
    FILE *cases;

    if (argc != 2) {
        fprintf(stderr, "usage: %s CASES\n", argv[0]);
        return 2;
    }
    cases = fopen(argv[1], "r");
    if (!cases) {
        perror(argv[1]);
        return 2;
    }

    while (fgets(line, sizeof line, cases)) {
        char kind[8];
        unsigned z_max, count;
        int used;

        row++;
        if (!strchr(line, '\n') || sscanf(line, "%7s %u%n", kind, &z_max, &used) != 2
            || parse_pairs(line + used, pairs, &count) < 0) {
            fprintf(stderr, "%s: bad row %u\n", argv[1], row);
            return 1;
        }
        if (!strcmp(kind, "route"))
            print_route(z_max, pairs, count);
        else if (!strcmp(kind, "split"))
            print_split(z_max, pairs, count);
        else {
            fprintf(stderr, "%s: unknown row kind %s on row %u\n", argv[1], kind, row);
            return 1;
        }
    }
    fclose(cases);
    return 0;
}
