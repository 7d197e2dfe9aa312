#ifndef IMB_DEM_ROUTE_H
#define IMB_DEM_ROUTE_H

#include <stdint.h>

/* largest network, Z_MAX 64 */
#define IMB_DEM_LANES_MAX         64u
#define IMB_DEM_SETTING_WORDS_MAX 11u

#define IMB_DEM_ERROR_RANGE    (-1)
#define IMB_DEM_ERROR_LANE     (-2)
#define IMB_DEM_ERROR_COLUMN   (-3)
#define IMB_DEM_ERROR_DEGREE   (-4)
#define IMB_DEM_ERROR_EDGE     (-5)
#define IMB_DEM_ERROR_Z_MAX    (-6)

typedef struct {
    uint8_t lane;
    uint8_t column;
} imb_dem_pair_t;

unsigned imb_dem_lanes(unsigned z_max);
unsigned imb_dem_setting_bits(unsigned z_max);
unsigned imb_dem_setting_words(unsigned z_max);

int imb_dem_route(unsigned z_max, const imb_dem_pair_t *pairs, unsigned count,
                  uint32_t setting_words[IMB_DEM_SETTING_WORDS_MAX], uint64_t *mask);

int imb_dem_split_row(unsigned z_max, const imb_dem_pair_t *edges, unsigned count, uint8_t *slot);

int imb_dem_apply(unsigned z_max, const uint32_t setting_words[IMB_DEM_SETTING_WORDS_MAX],
                  uint8_t source[IMB_DEM_LANES_MAX]);

#endif
