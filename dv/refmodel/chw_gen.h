/* Random network generator, called from the testbenches over DPI-C */

#ifndef CHW_GEN_H
#define CHW_GEN_H

#ifdef __cplusplus
extern "C" {
#endif

int gen_set_knob(const char *name, int value);
int gen_build(int seed, int mesh_x, int mesh_y, int steps);
int gen_write_count(void);
void gen_get_write(int index, int *tile_x, int *tile_y, int *word_addr, long long *data);
int gen_beat_count(int step_index);
long long gen_get_beat(int step_index, int index);
int gen_core_enabled(int tile_x, int tile_y);
int gen_comp_errors(int tile_x, int tile_y);
int gen_learn_epoch(void);
int gen_learn_reward(int step_index);

#ifdef __cplusplus
}
#endif

#endif
