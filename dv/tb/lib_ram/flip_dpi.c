// Soft-error injection from C, the way a harness reaches a macro model

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

extern void flip_bit(int addr, int bit_index);

int tb_flip_from_c(const char *scope_name, int addr, int bit_index) {
  svScope scope = svGetScopeFromName(scope_name);
  if (scope == 0) {
    return 1;
  }
  svSetScope(scope);
  flip_bit(addr, bit_index);
  return 0;
}

#ifdef __cplusplus
}
#endif
