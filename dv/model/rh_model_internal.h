#ifndef RH_MODEL_INTERNAL_H
#define RH_MODEL_INTERNAL_H

#include "rh_model.h"

#ifdef __cplusplus
extern "C" {
#endif

rh_u64 rh_splitmix(rh_u64 *state);
void rh_model_error(const char *format, ...);
int rh_model_verbose_level(void);
unsigned int rh_crc32c_update(unsigned int crc, const unsigned char *data, size_t length);

#ifdef __cplusplus
}
#endif

#endif
