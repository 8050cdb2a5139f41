/* Tacking-AM transaction-level reference model */
#ifndef TAK_MODEL_H
#define TAK_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Fit alone */
typedef struct {
  int32_t  p[5];
  uint32_t chi2;
  int32_t  restored;
  int32_t  x_rest;
  uint32_t psat;
  uint32_t chi2_sat;
  uint32_t rest_sat;
} tak_fit_result;

void tak_fit_ref(const uint64_t cset[24], const int16_t x[8], unsigned layers,
                 int majority, int missing, tak_fit_result *out);

/* Whole block */
void tak_model_init(int num_banks, int bank_patterns);
void tak_model_load_beat(uint64_t data, int last);
/* CTRL[1] is not acted on here, so call tak_model_flush at the flush write */
void tak_model_reg_write(uint32_t addr, uint32_t data);
/* Every word accepted on s_hit, with run set or clear. The model applies the joining rules. */
void tak_model_hit(int layer, uint32_t data, int tag, int last);
void tak_model_timeout_layer(int layer);
void tak_model_flush(void);
int  tak_model_track_avail(void);
/* The sticky field and the counters are taken at the pop, so a W1C write of the same cycle
   must come first */
void tak_model_track_pop(uint32_t word[8], int *last);
int  tak_model_mon_avail(void);
void tak_model_mon_pop(uint32_t *word, int *last);

/* Flush with the beat each m_ port holds valid at the flush write (1 = held) */
void tak_model_flush_held(int track_held, int mon_held);
/* Register file after the calls so far, with counters that follow the popped end-event words */
uint32_t tak_model_reg_read(uint32_t addr);
int tak_model_irq(void);

/* Stored layer words of a pattern, returns its enable */
int tak_model_pattern(int address, uint32_t words[8]);

/* Check-pattern: fired addresses in ascending order, returns the fired count */
int tak_check_ref(const uint32_t check_words[8], unsigned mask, int *addresses, int max);

#ifdef __cplusplus
}
#endif

#endif
