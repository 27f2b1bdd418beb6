/* Random fail maps on the testbench memories */

#include "sc_mbist_model.h"

#ifdef __cplusplus
extern "C" {
#endif

long long tb_mbist_map_apply(int mem, int kind, int fuse, int faulty_spares, long long seed,
                             int rtl_handle, int ref_handle);

/* Draw one map and load its defects into the memory behind the collar and
 * into the reference; returns the map's initial repair, or -1 */
long long tb_mbist_map_apply(int mem, int kind, int fuse, int faulty_spares, long long seed,
                             int rtl_handle, int ref_handle) {
  static struct sc_mbist_failmap map;
  uint64_t state = (uint64_t)seed;
  sc_mbist_failmap_random(&map, mem, kind, fuse, faulty_spares, &state);
  if (sc_mbist_failmap_apply(&map, rtl_handle) < 0) return -1;
  if (sc_mbist_failmap_apply(&map, ref_handle) < 0) return -1;
  return (long long)map.initial;
}

#ifdef __cplusplus
}
#endif
