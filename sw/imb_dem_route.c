#include "imb_dem_route.h"

#include <string.h>

#define UNSET 0xFFu

static unsigned lane_bits(unsigned z_max)
{
    unsigned n = 1u;

    while ((1u << n) < z_max)
        n++;
    return n;
}

unsigned imb_dem_lanes(unsigned z_max)
{
    if (z_max < 2u || z_max > IMB_DEM_LANES_MAX)
        return 0u;
    return 1u << lane_bits(z_max);
}

unsigned imb_dem_setting_bits(unsigned z_max)
{
    unsigned lanes = imb_dem_lanes(z_max);

    if (lanes == 0u)
        return 0u;
    return (2u * lane_bits(z_max) - 1u) * (lanes / 2u);
}

unsigned imb_dem_setting_words(unsigned z_max)
{
    return (imb_dem_setting_bits(z_max) + 31u) / 32u;
}

static void set_bit(uint32_t *words, unsigned bit)
{
    words[bit / 32u] |= (uint32_t)1u << (bit % 32u);
}

static unsigned get_bit(const uint32_t *words, unsigned bit)
{
    return (unsigned)(words[bit / 32u] >> (bit % 32u)) & 1u;
}

int imb_dem_route(unsigned z_max, const imb_dem_pair_t *pairs, unsigned count,
                  uint32_t setting_words[IMB_DEM_SETTING_WORDS_MAX], uint64_t *mask)
{
    uint8_t source[IMB_DEM_LANES_MAX], next[IMB_DEM_LANES_MAX];
    uint8_t output_of[IMB_DEM_LANES_MAX], colour[IMB_DEM_LANES_MAX];
    uint32_t words[IMB_DEM_SETTING_WORDS_MAX] = {0};
    uint64_t lanes_used = 0u, columns_used = 0u;
    unsigned lanes = imb_dem_lanes(z_max);
    unsigned n, stages, switches, column, level;

    if (lanes == 0u)
        return IMB_DEM_ERROR_Z_MAX;

    /* requested pairs */
    for (unsigned p = 0u; p < count; p++) {
        unsigned lane = pairs[p].lane;

        column = pairs[p].column;
        if (lane >= z_max || column >= z_max)
            return IMB_DEM_ERROR_RANGE;
        if ((lanes_used >> lane) & 1u)
            return IMB_DEM_ERROR_LANE;
        if ((columns_used >> column) & 1u)
            return IMB_DEM_ERROR_COLUMN;
        lanes_used |= (uint64_t)1u << lane;
        columns_used |= (uint64_t)1u << column;
        source[lane] = (uint8_t)column;
    }

    /* free outputs take free inputs in ascending order */
    column = 0u;
    for (unsigned lane = 0u; lane < lanes; lane++) {
        if ((lanes_used >> lane) & 1u)
            continue;
        while ((columns_used >> column) & 1u)
            column++;
        source[lane] = (uint8_t)column++;
    }

    n = lane_bits(z_max);
    stages = 2u * n - 1u;
    switches = lanes / 2u;

    /*
     * Subnetwork r of a level holds the lanes whose low level bits equal r. Its sub-output u is stored at
     * source[u << level | r] and names a sub-input, so a level's outer switch k is global switch k << level | r.
     */
    for (level = 0u; level + 1u < n; level++) {
        unsigned size = lanes >> level;

        for (unsigned r = 0u; r < (1u << level); r++) {
            for (unsigned u = 0u; u < size; u++) {
                output_of[source[u << level | r]] = (uint8_t)u;
                colour[u] = UNSET;
            }

            /* loop over the outer switches */
            for (unsigned start = 0u; start < size; start += 2u) {
                unsigned u = start;

                while (colour[u] == UNSET) {
                    colour[u] = 0u;
                    colour[u ^ 1u] = 1u;
                    u = output_of[source[(u ^ 1u) << level | r] ^ 1u];
                }
            }

            for (unsigned k = 0u; k < size / 2u; k++) {
                unsigned global = k << level | r;

                if (colour[output_of[2u * k]])
                    set_bit(words, level * switches + global);
                if (colour[2u * k])
                    set_bit(words, (stages - 1u - level) * switches + global);
                for (unsigned u = 2u * k; u < 2u * k + 2u; u++)
                    next[k << (level + 1u) | (unsigned)colour[u] << level | r] =
                        (uint8_t)(source[u << level | r] >> 1);
            }
        }
        memcpy(source, next, lanes);
    }

    /* middle stage */
    for (unsigned r = 0u; r < switches; r++)
        if (source[r])
            set_bit(words, level * switches + r);

    memcpy(setting_words, words, sizeof words);
    *mask = lanes_used;
    return 0;
}

int imb_dem_apply(unsigned z_max, const uint32_t setting_words[IMB_DEM_SETTING_WORDS_MAX],
                  uint8_t source[IMB_DEM_LANES_MAX])
{
    unsigned lanes = imb_dem_lanes(z_max);
    unsigned n, stages, switches;

    if (lanes == 0u)
        return IMB_DEM_ERROR_Z_MAX;
    n = lane_bits(z_max);
    stages = 2u * n - 1u;
    switches = lanes / 2u;

    for (unsigned lane = 0u; lane < lanes; lane++)
        source[lane] = (uint8_t)lane;

    for (unsigned stage = 0u; stage < stages; stage++) {
        unsigned d = stage < n ? stage : 2u * n - 2u - stage;

        for (unsigned k = 0u; k < switches; k++) {
            unsigned a = (k >> d) << (d + 1u) | (k & ((1u << d) - 1u));
            unsigned b = a + (1u << d);
            uint8_t held;

            if (!get_bit(setting_words, stage * switches + k))
                continue;
            held = source[a];
            source[a] = source[b];
            source[b] = held;
        }
    }
    return 0;
}

static void walk(const imb_dem_pair_t *edges, uint8_t touching[2][IMB_DEM_LANES_MAX][2],
                 uint8_t degree[2][IMB_DEM_LANES_MAX], uint8_t *slot, unsigned edge, unsigned side)
{
    unsigned colour = 0u;

    while (edge != UNSET && slot[edge] == UNSET) {
        unsigned node;

        slot[edge] = (uint8_t)colour;
        colour ^= 1u;
        side ^= 1u;
        node = side ? edges[edge].column : edges[edge].lane;
        if (degree[side][node] == 2u)
            edge = touching[side][node][touching[side][node][0] == edge ? 1 : 0];
        else
            edge = UNSET;
    }
}

int imb_dem_split_row(unsigned z_max, const imb_dem_pair_t *edges, unsigned count, uint8_t *slot)
{
    uint8_t touching[2][IMB_DEM_LANES_MAX][2];
    uint8_t degree[2][IMB_DEM_LANES_MAX] = {{0}};

    if (imb_dem_lanes(z_max) == 0u)
        return IMB_DEM_ERROR_Z_MAX;

    /* edges at every check lane and column */
    for (unsigned e = 0u; e < count; e++) {
        unsigned lane = edges[e].lane, column = edges[e].column;

        if (lane >= z_max || column >= z_max)
            return IMB_DEM_ERROR_RANGE;
        if (degree[0][lane] == 1u && edges[touching[0][lane][0]].column == column)
            return IMB_DEM_ERROR_EDGE;
        if (degree[0][lane] == 2u || degree[1][column] == 2u)
            return IMB_DEM_ERROR_DEGREE;
        touching[0][lane][degree[0][lane]++] = (uint8_t)e;
        touching[1][column][degree[1][column]++] = (uint8_t)e;
    }

    for (unsigned e = 0u; e < count; e++)
        slot[e] = UNSET;

    /* paths from an end first, then the even cycles */
    for (unsigned e = 0u; e < count; e++) {
        if (slot[e] == UNSET && degree[0][edges[e].lane] == 1u)
            walk(edges, touching, degree, slot, e, 0u);
        if (slot[e] == UNSET && degree[1][edges[e].column] == 1u)
            walk(edges, touching, degree, slot, e, 1u);
    }
    for (unsigned e = 0u; e < count; e++)
        if (slot[e] == UNSET)
            walk(edges, touching, degree, slot, e, 0u);
    return 0;
}
