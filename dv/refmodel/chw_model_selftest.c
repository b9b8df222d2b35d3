/* Directed corner cases of the reference model, with expected values worked by hand */

#include <stdio.h>
#include <string.h>

#include "chw_gen.h"
#include "chw_model.h"

#ifdef __cplusplus
extern "C" {
#endif

#define FULL 0xFF

#define WIN_SYNAPSE 0x00000
#define WIN_AXON_IN 0x04000
#define WIN_AXON_OUT 0x05000
#define WIN_STATE 0x06000
#define WIN_PROFILE 0x06400
#define WIN_CORE_REG 0x06600
#define WIN_FIRED 0x06800
#define WIN_FIRED_PAYLOAD 0x06880
#define WIN_ACC 0x08000
#define WIN_INBOX 0x0C000
#define WIN_PRE_TRACE 0x0E000
#define WIN_POST_TRACE 0x0F000
#define WIN_MCAST 0x1E000
#define WIN_ROUTER_COUNT 0x1E200
#define WIN_TILE_CTRL 0x1E400

#define CREG_LEARN_CONFIG 2
#define CREG_STEP_COUNT 8
#define CREG_TOTAL_COUNT 16
#define CREG_STEP_COMP_ERRORS 24
#define CREG_TOTAL_COMP_ERRORS 25

#define BEAT_EOS (1ULL << 62)
#define REG_LEARN_EPOCH 0x058
#define REG_LEARN_REWARD 0x060

static int failures;
static const char *current_case;

static void expect(long long got, long long want, const char *what) {
  if (got != want) {
    printf("selftest %s: %s is %lld (%#llx), expected %lld (%#llx)\n", current_case, what, got,
           (unsigned long long)got, want, (unsigned long long)want);
    failures++;
  }
}

static long long peek(int x, int y, int addr) {
  long long data;
  int status = model_read(x, y, addr, &data) & 3;
  if (status != 0) {
    printf("selftest %s: read of %#x at (%d,%d) answers status %d\n", current_case, addr, x, y, status);
    failures++;
  }
  return data;
}

static void poke(int x, int y, int addr, unsigned long long data) {
  int status = model_write(x, y, addr, (long long)data, FULL);
  if (status != 0) {
    printf("selftest %s: write of %#x at (%d,%d) answers status %d\n", current_case, addr, x, y, status);
    failures++;
  }
}

/* Formats */
static unsigned long long group_desc(int count, int weight_w, int delay_w, int is_signed, int exponent,
                                     int base_delay) {
  return ((unsigned long long)count << 14) | ((unsigned long long)(weight_w - 1) << 11) |
         ((unsigned long long)delay_w << 8) | ((unsigned long long)is_signed << 7) |
         ((unsigned long long)exponent << 4) | (unsigned long long)base_delay;
}

static unsigned long long axon_entry(int valid, int groups, int start, unsigned long long desc) {
  return ((unsigned long long)valid << 53) | ((unsigned long long)groups << 45) | ((unsigned long long)start << 25) |
         desc;
}

static unsigned long long profile_lo(int du, int dv, int bias, int refractory_period, int reset_mode, int graded,
                                     int shift) {
  return ((unsigned long long)du << 52) | ((unsigned long long)dv << 40) |
         ((unsigned long long)(bias & 0xFFFFFF) << 16) | ((unsigned long long)refractory_period << 8) |
         ((unsigned long long)reset_mode << 6) | ((unsigned long long)graded << 5) | (unsigned long long)shift;
}

static unsigned long long neuron_state(int profile, int refractory, int v, int u) {
  return ((unsigned long long)profile << 56) | ((unsigned long long)refractory << 48) |
         ((unsigned long long)(v & 0xFFFFFF) << 24) | (unsigned long long)(u & 0xFFFFFF);
}

static unsigned long long target(int dcount, int unicast, int dest, int axon) {
  return ((unsigned long long)dcount << 23) | ((unsigned long long)unicast << 22) | ((unsigned long long)dest << 12) |
         (unsigned long long)axon;
}

static unsigned long long spike_beat(int dcount, int route, int axon, int payload) {
  return ((unsigned long long)dcount << 32) | ((unsigned long long)route << 21) | ((unsigned long long)axon << 9) |
         (unsigned long long)payload;
}

static int unicast_route(int x, int y, int host) { return (host << 8) | (y << 4) | x; }

/* Quiet array: every core enabled and initialized, profile 0 never fires, no targets, no lists */
static void quiet_array(void) {
  int x;
  int y;
  int i;
  model_reset(2, 2, 0);
  for (y = 0; y < 2; y++) {
    for (x = 0; x < 2; x++) {
      poke(x, y, WIN_TILE_CTRL, 1);
      for (i = 0; i < 4096; i++) poke(x, y, WIN_AXON_IN + i, 0);
      for (i = 0; i < 2048; i++) poke(x, y, WIN_AXON_OUT + i, 0);
      for (i = 0; i < 1024; i++) poke(x, y, WIN_STATE + i, 0);
      for (i = 0; i < 16; i++) {
        poke(x, y, WIN_PROFILE + 2 * i, 0);
        poke(x, y, WIN_PROFILE + 2 * i + 1, 1000000);
      }
      for (i = 0; i < 128; i++) poke(x, y, WIN_MCAST + i, 0);
      poke(x, y, WIN_CORE_REG, 1);
    }
  }
}

/* A run of steps with gating on and the given spike beats in its first step */
static void run(int steps, const unsigned long long *beats, int count) {
  int i;
  for (i = 0; i < count; i++) model_input_beat((long long)beats[i]);
  for (i = 0; i < steps; i++) model_input_beat((long long)BEAT_EOS);
  model_run_start(steps, 1);
  for (i = 0; i < steps; i++) {
    model_run_step();
    if (model_step_status() != 0) {
      printf("selftest %s: step %d status %d\n", current_case, model_step(), model_step_status());
      failures++;
    }
  }
}

/* Write a field into a synapse memory image, LSB first from bit address b */
static void put_bits(unsigned long long *image, int b, unsigned long long value, int width) {
  int i;
  for (i = 0; i < width; i++) {
    int bit = b + i;
    if ((value >> i) & 1) image[bit >> 6] |= 1ULL << (bit & 63);
  }
}

/* An axon entry with valid set and no groups, and one with valid clear, each take a spike with no effect */
static void case_empty_axon(void) {
  unsigned long long beats[4];
  int n;
  int nonzero = 0;
  current_case = "empty_axon";
  quiet_array();
  poke(0, 0, WIN_AXON_IN + 5, axon_entry(1, 0, 123, group_desc(7, 8, 4, 0, 0, 0)));
  poke(0, 0, WIN_AXON_IN + 6, axon_entry(0, 1, 123, group_desc(7, 8, 4, 0, 0, 0)));
  beats[0] = spike_beat(1, unicast_route(0, 0, 0), 5, 256);
  beats[1] = spike_beat(1, unicast_route(0, 0, 0), 6, 100);
  beats[2] = spike_beat(1, unicast_route(0, 0, 0), 6, 200);
  beats[3] = spike_beat(1, unicast_route(0, 0, 0), 5, 30);

  /* Step 1: the flits land in the parity-1 buffer, two collide and the larger payloads stay */
  run(1, beats, 4);
  expect(peek(0, 0, WIN_INBOX + 4096 + 5), 0x200 | 256, "inbox axon 5 after step 1");
  expect(peek(0, 0, WIN_INBOX + 4096 + 6), 0x200 | 200, "inbox axon 6 after step 1");
  /* The inbox counters count the buffer when integrate walks it, so nothing yet */
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + 0), 0, "spikes in before the walk");
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + 5), 0, "collisions before the walk");

  /* Step 2: integrate consumes both, no events, no accumulator changes */
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + 0), 4, "spikes in");
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COUNT + 5), 2, "collisions");
  expect(peek(0, 0, WIN_INBOX + 4096 + 5), 0, "inbox axon 5 after step 2");
  expect(peek(0, 0, WIN_INBOX + 4096 + 6), 0, "inbox axon 6 after step 2");
  expect(peek(0, 0, WIN_CORE_REG + CREG_STEP_COUNT + 1), 0, "synapse events");
  for (n = 0; n < 4096; n++) nonzero |= peek(0, 0, WIN_ACC + n) != 0;
  expect(nonzero, 0, "any accumulator word");
}

/* Neuron 0 of (1,0) fires in step 1 into group 3: L and N and W at (1,0), L at (1,1), L and the host at (0,0) */
static void case_local_tree(void) {
  current_case = "local_tree";
  quiet_array();
  poke(1, 0, WIN_PROFILE + 2, profile_lo(0, 0, 10, 0, 0, 0, 0));
  poke(1, 0, WIN_PROFILE + 3, 5);
  poke(1, 0, WIN_STATE + 0, neuron_state(1, 0, 0, 0));
  poke(1, 0, WIN_AXON_OUT + 0, target(4, 0, 3, 7));

  /* Group 3 is entry 3 of row 0, bits 23:18, valid at bit 23 */
  poke(1, 0, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x02 | 0x10) << 18);
  poke(1, 1, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01) << 18);
  poke(0, 0, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x10) << 18);

  /* v' = 0 + 0 + 10 >= 5, binary; four destinations, one of them the host */
  run(1, NULL, 0);
  expect(model_get_fired(1, 0, 0), 256, "payload of neuron 0");
  expect(peek(1, 0, WIN_FIRED), 1, "fired word 0 of (1,0)");
  expect(peek(1, 0, WIN_FIRED_PAYLOAD), 256, "fired payload 0 of (1,0)");
  expect(model_output_count(1), 1, "host spikes of step 1");
  expect(model_get_delivery(1, 1, 0, 0) + model_get_delivery(1, 1, 0, 1) + model_get_delivery(1, 1, 0, 4), 3,
         "copies leaving (1,0) on L, N and W");
  expect(model_get_delivery(1, 1, 0, 2) + model_get_delivery(1, 1, 0, 3), 0, "copies leaving (1,0) on E and S");
  expect(model_get_delivery(1, 1, 1, 0), 1, "copies leaving (1,1) on L");
  expect(model_get_delivery(1, 0, 0, 0), 1, "copies leaving (0,0) on L");
  expect(model_get_delivery(1, 0, 0, 4), 1, "copies leaving (0,0) on W");
  expect(model_get_delivery(1, 0, 1, 0), 0, "copies leaving (0,1) on L");
  expect(peek(1, 0, WIN_INBOX + 4096 + 7), 0x300, "inbox of (1,0), axon 7");
  expect(peek(1, 1, WIN_INBOX + 4096 + 7), 0x300, "inbox of (1,1), axon 7");
  expect(peek(0, 0, WIN_INBOX + 4096 + 7), 0x300, "inbox of (0,0), axon 7");
  expect(peek(0, 1, WIN_INBOX + 4096 + 7), 0, "inbox of (0,1), axon 7");
  expect(peek(1, 0, WIN_ROUTER_COUNT + 4), 3, "flits out of (1,0)");
  expect(peek(0, 0, WIN_ROUTER_COUNT + 3), 1, "flits into (0,0)");

  /* The same flit with a count of 3 cannot close its step */
  quiet_array();
  poke(1, 0, WIN_PROFILE + 2, profile_lo(0, 0, 10, 0, 0, 0, 0));
  poke(1, 0, WIN_PROFILE + 3, 5);
  poke(1, 0, WIN_STATE + 0, neuron_state(1, 0, 0, 0));
  poke(1, 0, WIN_AXON_OUT + 0, target(3, 0, 3, 7));
  poke(1, 0, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x02 | 0x10) << 18);
  poke(1, 1, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01) << 18);
  poke(0, 0, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x10) << 18);
  model_input_beat((long long)BEAT_EOS);
  model_run_start(1, 1);
  model_run_step();
  expect(model_step_status(), 2, "step status with a wrong count");

  /* At (1,1), arriving from S, a mask with E or W is illegal and drops the whole flit */
  quiet_array();
  poke(1, 0, WIN_PROFILE + 2, profile_lo(0, 0, 10, 0, 0, 0, 0));
  poke(1, 0, WIN_PROFILE + 3, 5);
  poke(1, 0, WIN_STATE + 0, neuron_state(1, 0, 0, 0));
  poke(1, 0, WIN_AXON_OUT + 0, target(2, 0, 3, 7));
  poke(1, 0, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x02) << 18);
  poke(1, 1, WIN_MCAST + 0, (unsigned long long)(0x20 | 0x01 | 0x10) << 18);
  model_input_beat((long long)BEAT_EOS);
  model_run_start(1, 1);
  model_run_step();
  expect(model_step_status(), 1, "step status with an illegal mask");
  expect(peek(1, 1, WIN_ROUTER_COUNT + 0), 1, "illegal-mask drops at (1,1)");
  expect(peek(1, 1, WIN_INBOX + 4096 + 7), 0, "inbox of (1,1) after the drop");
  expect(peek(1, 0, WIN_INBOX + 4096 + 7), 0x300, "inbox of (1,0) after the drop");
  expect(model_reg_read(0x050), 1, "array error count");

  /* At (0,0), arriving from N, E is illegal even though the neighbour exists */
  quiet_array();
  poke(0, 1, WIN_PROFILE + 2, profile_lo(0, 0, 10, 0, 0, 0, 0));
  poke(0, 1, WIN_PROFILE + 3, 5);
  poke(0, 1, WIN_STATE + 0, neuron_state(1, 0, 0, 0));
  poke(0, 1, WIN_AXON_OUT + 0, target(2, 0, 9, 7));
  poke(0, 1, WIN_MCAST + 1, (unsigned long long)(0x20 | 0x08) << 6);
  poke(0, 0, WIN_MCAST + 1, (unsigned long long)(0x20 | 0x01 | 0x04) << 6);
  model_input_beat((long long)BEAT_EOS);
  model_run_start(1, 1);
  model_run_step();
  expect(model_step_status(), 1, "step status with E requested from N");
  expect(peek(0, 0, WIN_ROUTER_COUNT + 0), 1, "illegal-mask drops at (0,0)");
}

/* Axon 10 has delay 15 and weight 100, axon 11 delay 0 and weight 50, both to neuron 20 */
static void case_delay_ring(void) {
  unsigned long long beats[2];
  unsigned long long beat;
  int step;
  int i;
  current_case = "delay_ring";
  quiet_array();

  /* One 22-bit entry each at bit 0 and bit 64: target 20, 4-bit delay, 8-bit unsigned weight */
  poke(0, 0, WIN_SYNAPSE + 0, 20 | (15 << 10) | (100 << 14));
  poke(0, 0, WIN_SYNAPSE + 1, 20 | (0 << 10) | (50 << 14));
  poke(0, 0, WIN_AXON_IN + 10, axon_entry(1, 1, 0, group_desc(1, 8, 4, 0, 0, 0)));
  poke(0, 0, WIN_AXON_IN + 11, axon_entry(1, 1, 64, group_desc(1, 8, 4, 0, 0, 0)));

  /* Axon 13: base delay 12 plus field 9 is capped at 15, weight 1 to neuron 21 */
  poke(0, 0, WIN_SYNAPSE + 2, 21 | (9 << 10) | (1 << 14));
  poke(0, 0, WIN_AXON_IN + 13, axon_entry(1, 1, 128, group_desc(1, 8, 4, 0, 0, 12)));

  /* Injected in step 1, integrated at step 2 into slot (2 + 15) mod 16 = 1 */
  beats[0] = spike_beat(1, unicast_route(0, 0, 0), 10, 256);
  beats[1] = spike_beat(1, unicast_route(0, 0, 0), 13, 256);
  run(1, beats, 2);
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_ACC + 4 * 20), 100LL << 16, "slots 0-3 of neuron 20 after step 2");
  expect(peek(0, 0, WIN_ACC + 4 * 21), 1LL << 16, "slots 0-3 of neuron 21 after step 2");

  /* Steps 3 to 15 read slots 3 to 15, so slot 1 waits */
  for (step = 3; step <= 15; step++) run(1, NULL, 0);
  expect(peek(0, 0, WIN_ACC + 4 * 20), 100LL << 16, "slots 0-3 of neuron 20 after step 15");

  /* Injected in step 16, integrated at step 17 into slot 17 mod 16 = 1, then update of 17 reads 150 */
  beat = spike_beat(1, unicast_route(0, 0, 0), 11, 256);
  run(1, &beat, 1);
  expect(peek(0, 0, WIN_STATE + 20), 0, "state of neuron 20 after step 16");
  run(1, NULL, 0);
  expect(model_step(), 17, "step");
  expect(peek(0, 0, WIN_ACC + 4 * 20), 0, "slots 0-3 of neuron 20 after step 17");
  expect(peek(0, 0, WIN_STATE + 20), (long long)neuron_state(0, 0, 150, 150), "state of neuron 20 after step 17");
  for (i = 0; i < 1024; i++) {
    if (i != 20 && i != 21 && peek(0, 0, WIN_STATE + i) != 0) {
      expect(peek(0, 0, WIN_STATE + i), 0, "state of another neuron");
      break;
    }
  }
}

/* Axon 12: two 3-bit entries and an 8-bit signed group, all starting in synapse word 10 */
static void case_width_change(void) {
  unsigned long long image[16];
  unsigned long long beat;
  int start = 64 * 10 + 3;
  int w;
  current_case = "width_change";
  quiet_array();
  memset(image, 0, sizeof(image));

  /* Group A from the axon entry: 15-bit entries at 643 and 658 */
  put_bits(image, start, 0x6C05, 15);
  put_bits(image, start + 15, 6 | (0 << 10) | (7 << 12), 15);

  /* Group B: descriptor at 673, one 18-bit entry at 698 crossing into word 11 */
  put_bits(image, start + 30, group_desc(1, 8, 0, 1, 0, 2), 25);
  put_bits(image, start + 55, 7 | (0xF0 << 10), 18);
  for (w = 0; w < 16; w++) poke(0, 0, WIN_SYNAPSE + w, image[w]);
  poke(0, 0, WIN_AXON_IN + 12, axon_entry(1, 2, start, group_desc(2, 3, 2, 0, 1, 4)));

  /* Payload 128 halves each weight value: 12 -> 6 at delay 7, 14 -> 7 at delay 4, -16 -> -8 at delay 2 */
  beat = spike_beat(1, unicast_route(0, 0, 0), 12, 128);
  run(1, &beat, 1);
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_CORE_REG + CREG_STEP_COUNT + 1), 3, "synapse events");
  expect(peek(0, 0, WIN_ACC + 4 * 5 + 2), 6LL << 16, "neuron 5 slots 8-11, slot 9 = 6");
  expect(peek(0, 0, WIN_ACC + 4 * 6 + 1), 7LL << 32, "neuron 6 slots 4-7, slot 6 = 7");
  expect(peek(0, 0, WIN_ACC + 4 * 7 + 1), 0xFFF8, "neuron 7 slots 4-7, slot 4 = -8");

  /* Contribution rounding and saturation */
  expect(model_contribution(-16, 100), -6, "contribution of -16 at payload 100");
  expect(model_contribution(12, 256), 12, "contribution of 12 binary");
  expect(model_contribution(32640, 511), 32767, "contribution of 32640 at payload 511");
  expect(model_contribution(-16384, 511), -32704, "contribution of -16384 at payload 511");
  expect(model_contribution(-16384, 0), 0, "contribution at payload 0");
}

/* Neurons leave refractory in the same step their current hits a rail */
static void case_rails(void) {
  long long state;
  current_case = "rails";
  quiet_array();

  /* Profile 3: no decay, no bias, threshold at the top rail, reset none, refractory period 2 */
  poke(0, 0, WIN_PROFILE + 6, profile_lo(0, 0, 0, 2, 2, 0, 0));
  poke(0, 0, WIN_PROFILE + 7, 0x7FFFFF);

  /* Profile 4: current decay 1024 */
  poke(0, 0, WIN_PROFILE + 8, profile_lo(1024, 0, 0, 0, 0, 0, 0));
  poke(0, 0, WIN_PROFILE + 9, 1000000);

  /* Profile 5: graded, shift 2, bias 2000, threshold 1000, subtract, refractory period 3 */
  poke(0, 0, WIN_PROFILE + 10, profile_lo(0, 0, 2000, 3, 1, 1, 2));
  poke(0, 0, WIN_PROFILE + 11, 1000);

  /* Profile 6: as profile 5 with shift 0 */
  poke(0, 0, WIN_PROFILE + 12, profile_lo(0, 0, 2000, 3, 1, 1, 0));
  poke(0, 0, WIN_PROFILE + 13, 1000);

  poke(0, 0, WIN_STATE + 0, neuron_state(3, 1, 100, 8388000));
  poke(0, 0, WIN_STATE + 1, neuron_state(3, 1, -5, -8388000));
  poke(0, 0, WIN_STATE + 2, neuron_state(4, 0, 0, -1001));
  poke(0, 0, WIN_STATE + 3, neuron_state(5, 0, 0, 0));
  poke(0, 0, WIN_STATE + 4, neuron_state(6, 0, 0, 0));

  /* Slot 1, read by the update of step 1: +32767 and -32768 */
  poke(0, 0, WIN_ACC + 4 * 0, 0x7FFFULL << 16);
  poke(0, 0, WIN_ACC + 4 * 1, 0x8000ULL << 16);

  /* Step 1: r 1 -> 0 with v held, u saturates: 8388000 + 32767 -> 8388607, -8388000 - 32768 -> -8388608 */
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_STATE + 0), (long long)neuron_state(3, 0, 100, 8388607), "neuron 0 after step 1");
  expect(peek(0, 0, WIN_STATE + 1), (long long)neuron_state(3, 0, -5, -8388608), "neuron 1 after step 1");
  expect(model_get_fired(0, 0, 0), -1, "neuron 0 fired in step 1");

  /* -1001 * 3072 = -3075072, truncated toward zero to -750, and v = 0 + (-750) */
  expect(peek(0, 0, WIN_STATE + 2), (long long)neuron_state(4, 0, -750, -750), "neuron 2 after step 1");

  /* v' = 2000, payload (2000 - 1000) >> 2 = 250 and v -> 1000; with shift 0, 1000 saturates to 255 */
  expect(model_get_fired(0, 0, 3), 250, "payload of neuron 3");
  expect(model_get_fired(0, 0, 4), 255, "payload of neuron 4");
  expect(peek(0, 0, WIN_STATE + 3), (long long)neuron_state(5, 3, 1000, 0), "neuron 3 after step 1");
  expect(peek(0, 0, WIN_FIRED), 0x18, "fired word 0 after step 1");
  expect(peek(0, 0, WIN_FIRED_PAYLOAD + 3), 250, "fired payload of neuron 3");
  expect(peek(0, 0, WIN_FIRED_PAYLOAD + 0), 0, "fired payload of neuron 0");

  /* Step 2: v = sat24(100 + 8388607) = 8388607 >= threshold, fires binary, reset none keeps v, r = 2 */
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_STATE + 0), (long long)neuron_state(3, 2, 8388607, 8388607), "neuron 0 after step 2");
  expect(model_get_fired(0, 0, 0), 256, "payload of neuron 0");
  expect(peek(0, 0, WIN_STATE + 1), (long long)neuron_state(3, 0, -8388608, -8388608), "neuron 1 after step 2");
  expect(model_get_fired(0, 0, 1), -1, "neuron 1 fired in step 2");

  /* Neuron 3 is refractory (3 -> 2) and holds v = 1000 */
  state = peek(0, 0, WIN_STATE + 3);
  expect(state, (long long)neuron_state(5, 2, 1000, 0), "neuron 3 after step 2");
  expect(peek(0, 0, WIN_CORE_REG + CREG_STEP_COUNT + 2), 1, "neurons fired in step 2");
}

/* Every management address the interface names, and the holes between */
static void case_addresses(void) {
  long long data;
  current_case = "addresses";
  model_reset(2, 2, 0);
  expect(model_read(0, 0, WIN_STATE, &data) & 3, 2, "read of a disabled core");
  expect(model_read(0, 0, 0x1E400 + 2, &data), 0, "drop count read");
  expect(data, 1, "requests dropped at a disabled core");
  expect(model_write(0, 0, WIN_TILE_CTRL, 1, FULL), 0, "enable write");
  expect(model_read(0, 0, WIN_TILE_CTRL, &data), 0, "enable read");
  expect(data, 3, "enable written and in force");
  expect(model_read(0, 0, 0x6420, &data) & 3, 1, "hole after the profiles");
  expect(model_read(0, 0, 0x6602, &data) & 3, 1, "learning configuration in the inference build");
  expect(model_read(0, 0, 0x660E, &data) & 7, 4, "step integrate cycles, unknown");
  expect(model_read(0, 0, 0x6617, &data) & 7, 4, "total update cycles, unknown");
  expect(model_read(0, 0, 0x6618, &data), 0, "step compartment errors");
  expect(model_read(0, 0, 0x6619, &data), 0, "total compartment errors");
  expect(model_read(0, 0, 0x661A, &data) & 3, 1, "core register word 26");
  expect(model_read(0, 0, 0xE000, &data) & 3, 1, "pre traces in the inference build");
  expect(model_read(0, 0, 0x1E205, &data) & 3, 1, "router counter word 5");
  expect(model_read(0, 0, 0x1E404, &data) & 3, 1, "tile control word 4");
  expect(model_read(0, 0, 0x1E080, &data) & 3, 1, "after the multicast table");
  expect(model_write(0, 0, WIN_PROFILE + 1, -1, FULL), 0, "profile high write");
  expect(model_read(0, 0, WIN_PROFILE + 1, &data), 0, "profile high read");
  expect(data, 0x7FFFFFFF, "profile high keeps the threshold and the tree fields");
  expect(model_write(0, 0, WIN_MCAST + 3, -1, 0x0F), 0, "partial table write");
  expect(model_read(0, 0, WIN_MCAST + 3, &data) & 4, 4, "table row after a partial write of an unknown row");
}

/* Generated networks keep every step closable: no drop, exact counts, nothing read before it was written */
static void case_random_networks(void) {
  static const int sizes[3][2] = {{2, 2}, {3, 2}, {4, 4}};
  int seed;
  current_case = "random_networks";
  for (seed = 1; seed <= 3; seed++) {
    int mesh_x = sizes[seed - 1][0];
    int mesh_y = sizes[seed - 1][1];
    int steps = 6;
    int fired = 0;
    int outputs = 0;
    int writes;
    int i;
    int x;
    int y;
    model_reset(mesh_x, mesh_y, 0);
    writes = gen_build(seed, mesh_x, mesh_y, steps);
    for (y = 0; y < mesh_y; y++) {
      for (x = 0; x < mesh_x; x++) model_write(x, y, WIN_TILE_CTRL, gen_core_enabled(x, y), FULL);
    }
    for (i = 0; i < writes; i++) {
      int addr;
      long long data;
      gen_get_write(i, &x, &y, &addr, &data);
      if (model_write(x, y, addr, data, FULL) != 0 && gen_core_enabled(x, y)) {
        printf("selftest %s: generated write %#x at (%d,%d) refused\n", current_case, addr, x, y);
        failures++;
      }
    }
    for (y = 0; y < mesh_y; y++) {
      for (x = 0; x < mesh_x; x++) model_write(x, y, WIN_CORE_REG, 1, FULL);
    }
    for (i = 0; i < steps; i++) {
      int k;
      for (k = 0; k < gen_beat_count(i); k++) model_input_beat(gen_get_beat(i, k));
      model_input_beat((long long)BEAT_EOS);
    }
    model_run_start(steps, 1);
    for (i = 0; i < steps; i++) {
      int step = model_run_step();
      if (model_step_status() != 0) {
        printf("selftest %s: seed %d step %d status %d\n", current_case, seed, step, model_step_status());
        failures++;
      }
      outputs += model_output_count(step);
      for (y = 0; y < mesh_y; y++) {
        for (x = 0; x < mesh_x; x++) fired += model_step_fired(x, y);
      }
    }
    printf("selftest %s: seed %d, %dx%d, %d writes, %d fired, %d output spikes\n", current_case, seed, mesh_x, mesh_y,
           writes, fired, outputs);
    if (fired == 0 || outputs == 0) {
      printf("selftest %s: seed %d gives no activity\n", current_case, seed);
      failures++;
    }
  }
}


/* Learning: one core of a learning array whose neurons fire only when their voltage is written to the rail */
static void learning_core(unsigned long long config) {
  int i;
  model_reset(2, 2, 1);
  poke(0, 0, WIN_TILE_CTRL, 1);
  for (i = 0; i < 4096; i++) poke(0, 0, WIN_AXON_IN + i, 0);
  for (i = 0; i < 2048; i++) poke(0, 0, WIN_AXON_OUT + i, 0);
  for (i = 0; i < 1024; i++) poke(0, 0, WIN_STATE + i, 0);
  for (i = 0; i < 16384; i++) poke(0, 0, WIN_SYNAPSE + i, 0);
  for (i = 0; i < 16; i++) {
    poke(0, 0, WIN_PROFILE + 2 * i, profile_lo(4095, 0, 0, 0, 0, 0, 0));
    poke(0, 0, WIN_PROFILE + 2 * i + 1, 1000000);
  }
  poke(0, 0, WIN_CORE_REG, 1);
  poke(0, 0, WIN_CORE_REG + CREG_LEARN_CONFIG, config);
}

static void force_fire(int neuron) { poke(0, 0, WIN_STATE + neuron, neuron_state(0, 0, 0x7FFFFF, 0)); }

static void core_spike(int step, int axon) { model_core_spike(0, 0, ((step & 1) << 21) | (axon << 9) | 256); }

/* Axon 3 holds synapses to neuron 7 (8-bit unsigned weight 100) and neuron 8 (8-bit unsigned weight 250) */
static void example_list(void) {
  unsigned long long image[1] = {0};
  put_bits(image, 0, 7 | (100ULL << 10), 18);
  put_bits(image, 18, 8 | (250ULL << 10), 18);
  poke(0, 0, WIN_SYNAPSE, image[0]);
  poke(0, 0, WIN_AXON_IN + 3, axon_entry(1, 1, 0, group_desc(2, 8, 0, 0, 0, 0)));
}

/* The worked example of the rule: bump 128, decay 128, epoch of 5 steps. Steps 1 to 5 are positions 0 to 4, and
 * a spike delivered in step s is integrated in step s+1 */
static void run_example(int pre_position, int post_position, int reward) {
  int step;
  learning_core((128ULL << 16) | (128ULL << 8) | 128ULL);
  example_list();
  for (step = 1; step <= 5; step++) {
    int sweeps;
    if (step == pre_position) core_spike(step, 3);
    if (step == post_position + 1) {
      force_fire(7);
      force_fire(8);
    }
    sweeps = model_core_step(0, 0, step, 1, 5, reward);
    expect(sweeps, step == 5, "sweeps of the step");
    if (model_step_status() != 0) {
      printf("selftest %s: step %d status %d\n", current_case, step, model_step_status());
      failures++;
    }
  }
  expect(model_epoch_position(0, 0), 0, "epoch position after the epoch");
}

static void case_learn_example(void) {
  long long word;
  current_case = "learn_example_causal";
  /* Pre at position 2, post at 4: P(4) = 32, LTD = 0, so 100 + 32 and 250 + 32 clamped to 255 */
  run_example(2, 4, 1);
  word = peek(0, 0, WIN_SYNAPSE);
  expect((word >> 10) & 0xFF, 132, "weight to neuron 7");
  expect((word >> 28) & 0xFF, 255, "weight to neuron 8, clamped at the top");
  expect(peek(0, 0, WIN_PRE_TRACE + 3), 32, "pre trace word after the sweep");
  expect(peek(0, 0, WIN_POST_TRACE + 7), 128, "post trace word after the sweep");
  expect(peek(0, 0, WIN_PRE_TRACE + 4), 0, "trace of a silent axon");

  current_case = "learn_example_acausal";
  /* Post at position 2, pre at 4: LTP = 0 and LTD = Q(3) decayed = 64 / 2 = 32 */
  run_example(4, 2, 1);
  word = peek(0, 0, WIN_SYNAPSE);
  expect((word >> 10) & 0xFF, 68, "weight to neuron 7");
  expect((word >> 28) & 0xFF, 218, "weight to neuron 8");
  expect(peek(0, 0, WIN_PRE_TRACE + 3), 128, "pre trace word after the sweep");
  expect(peek(0, 0, WIN_POST_TRACE + 7), 32, "post trace word after the sweep");

  current_case = "learn_example_negative_reward";
  /* Reward -4 (0xFC): 100 - 128 clamps to 0, 250 - 128 = 122 */
  run_example(2, 4, 0xFC);
  word = peek(0, 0, WIN_SYNAPSE);
  expect((word >> 10) & 0xFF, 0, "weight to neuron 7, clamped at the bottom");
  expect((word >> 28) & 0xFF, 122, "weight to neuron 8");

  current_case = "learn_example_same_step";
  /* Pre and post both at position 4: LTP = P(4) = 128 counts the same step, LTD = Q(3) decayed = 0 */
  run_example(4, 4, 1);
  word = peek(0, 0, WIN_SYNAPSE);
  expect((word >> 10) & 0xFF, 228, "weight to neuron 7");
  expect(word >> 36, 0, "bits after the list");
}

/* History and position through the array path, with the epoch length and reward latched at the epoch start */
static void case_learn_latch(void) {
  long long word;
  current_case = "learn_latch";
  learning_core((128ULL << 16) | (128ULL << 8) | 128ULL);
  example_list();
  model_reg_write(REG_LEARN_EPOCH, 12);
  expect(model_reg_read(REG_LEARN_EPOCH), 8, "epoch length above 8");
  model_reg_write(REG_LEARN_EPOCH, 3);
  model_reg_write(REG_LEARN_REWARD, 1);
  force_fire(7);
  run(1, NULL, 0);
  /* Written in mid-epoch, so the epoch that runs keeps length 3 and reward 1 */
  model_reg_write(REG_LEARN_EPOCH, 0);
  model_reg_write(REG_LEARN_REWARD, 0x80);
  expect(peek(0, 0, WIN_POST_TRACE + 7), 0x100, "history of a post spike at position 0");
  expect(model_epoch_position(0, 0), 1, "position after one update");
  run(2, NULL, 0);
  expect(model_epoch_position(0, 0), 0, "position after the sweep");
  /* Q(0) = 128, Q(1) = 64, Q(2) = 32, and no pre spike, so the weight is kept */
  expect(peek(0, 0, WIN_POST_TRACE + 7), 32, "post trace after the sweep");
  word = peek(0, 0, WIN_SYNAPSE);
  expect((word >> 10) & 0xFF, 100, "weight with no pre spike");
  /* Learning is now off: no history, no position */
  force_fire(7);
  run(2, NULL, 0);
  expect(peek(0, 0, WIN_POST_TRACE + 7), 32, "post trace with learning off");
  expect(model_epoch_position(0, 0), 0, "position with learning off");
  expect(model_read(0, 0, WIN_PRE_TRACE + 4095, &word), 0, "last pre trace word");
  expect(model_read(0, 0, WIN_POST_TRACE + 1024, &word) & 3, 1, "after the post traces");
}

/* The clamps of every width, worked by hand */
static void case_learn_clamps(void) {
  int width;
  current_case = "learn_clamps";
  for (width = 1; width <= 8; width++) {
    int top = (1 << width) - 1;
    int signed_top = (1 << (width - 1)) - 1;
    int signed_bottom = 1 << (width - 1);
    expect(model_learn_weight(top, width, 0, 1, 300, 0, 0), top, "unsigned at the top");
    expect(model_learn_weight(0, width, 0, -1, 300, 0, 0), 0, "unsigned at the bottom");
    expect(model_learn_weight(signed_top, width, 1, 1, 300, 0, 0), signed_top, "signed at the top");
    expect(model_learn_weight(signed_bottom, width, 1, 1, 0, 300, 0), signed_bottom, "signed at the bottom");
  }
  expect(model_learn_weight(6, 3, 0, 1, 32, 0, 0), 7, "3-bit unsigned 6 + 32");
  expect(model_learn_weight(1, 3, 0, -1, 32, 0, 0), 0, "3-bit unsigned 1 - 32");
  expect(model_learn_weight(6, 4, 1, 1, 32, 0, 0), 7, "4-bit signed 6 + 32");
  expect(model_learn_weight(10, 4, 1, 1, 0, 32, 0), 8, "4-bit signed -6 - 32");
  expect(model_learn_weight(1, 1, 1, 1, 5, 0, 0), 0, "1-bit signed -1 + 5");
  expect(model_learn_weight(0, 1, 1, 1, 0, 5, 0), 1, "1-bit signed 0 - 5");
  expect(model_learn_weight(0x7F, 8, 1, 127, 2040, 0, 15), 0x7F, "8-bit signed 127 + 7");
  expect(model_learn_weight(0x80, 8, 1, -128, 2040, 0, 0), 0x80, "8-bit signed -128 - 261,120");
  expect(model_learn_weight(0x80, 8, 1, -128, 0, 2040, 0), 0x7F, "8-bit signed -128 + 261,120");
  /* Truncation toward zero, not a floor: -3 / 2 = -1 and 3 / 2 = 1 */
  expect(model_learn_weight(5, 4, 0, -3, 1, 0, 1), 4, "-3 / 2");
  expect(model_learn_weight(5, 4, 0, 3, 1, 0, 1), 6, "3 / 2");
  expect(model_learn_weight(5, 4, 0, 0, 2040, 0, 0), 5, "reward 0");
  expect(model_learn_weight(5, 4, 0, -1, 15, 0, 4), 5, "-15 / 16");
}

/* A generated learning network: every run of one epoch ends in a sweep that changes some weights */
static void case_learn_random_network(void) {
  int steps = 12;
  int writes;
  int changed = 0;
  int i;
  int x;
  int y;
  current_case = "learn_random_network";
  model_reset(2, 2, 1);
  gen_set_knob("learning", 1);
  gen_set_knob("learn_epoch", 3);
  writes = gen_build(11, 2, 2, steps);
  gen_set_knob("learning", 0);
  gen_set_knob("learn_epoch", 0);
  expect(gen_learn_epoch(), 3, "generated epoch length");
  for (y = 0; y < 2; y++) {
    for (x = 0; x < 2; x++) model_write(x, y, WIN_TILE_CTRL, gen_core_enabled(x, y), FULL);
  }
  for (i = 0; i < writes; i++) {
    int addr;
    long long data;
    gen_get_write(i, &x, &y, &addr, &data);
    if (model_write(x, y, addr, data, FULL) != 0 && gen_core_enabled(x, y)) {
      printf("selftest %s: generated write %#x at (%d,%d) refused\n", current_case, addr, x, y);
      failures++;
    }
  }
  for (y = 0; y < 2; y++) {
    for (x = 0; x < 2; x++) model_write(x, y, WIN_CORE_REG, 1, FULL);
  }
  model_reg_write(REG_LEARN_EPOCH, gen_learn_epoch());
  for (i = 0; i < steps; i += 3) {
    int k;
    int j;
    model_reg_write(REG_LEARN_REWARD, gen_learn_reward(i) | 1);
    for (j = i; j < i + 3; j++) {
      for (k = 0; k < gen_beat_count(j); k++) model_input_beat(gen_get_beat(j, k));
      model_input_beat((long long)BEAT_EOS);
    }
    model_run_start(3, 1);
    for (j = 0; j < 3; j++) {
      model_run_step();
      if (model_step_status() != 0) {
        printf("selftest %s: step %d status %d\n", current_case, model_step(), model_step_status());
        failures++;
      }
    }
    for (y = 0; y < 2; y++) {
      for (x = 0; x < 2; x++) expect(model_epoch_position(x, y), 0, "position after a run of one epoch");
    }
  }
  for (i = 0; i < writes; i++) {
    int addr;
    long long data;
    long long now;
    gen_get_write(i, &x, &y, &addr, &data);
    if (addr < 0x4000 && gen_core_enabled(x, y) && model_read(x, y, addr, &now) == 0 && now != data) changed++;
  }
  printf("selftest %s: %d synapse words changed by learning\n", current_case, changed);
  if (changed == 0) {
    printf("selftest %s: no weight changed\n", current_case);
    failures++;
  }
}

/* Dendritic trees, worked by hand. The lane cases run one lane through model_lane_update, entry j being neuron
 * 8j + lane, with every other entry a point neuron of profile 0 that never fires. */
static unsigned long long profile_hi(int threshold, int join_shift, int voltage_join, int fire_join, int from_root) {
  return ((unsigned long long)from_root << 30) | ((unsigned long long)fire_join << 28) |
         ((unsigned long long)voltage_join << 27) | ((unsigned long long)join_shift << 24) |
         (unsigned long long)(threshold & 0xFFFFFF);
}

static unsigned long long tree_state(int profile, int refractory, int v, int u, int pop, int push) {
  return ((unsigned long long)pop << 61) | ((unsigned long long)push << 60) | neuron_state(profile, refractory, v, u);
}

static long long lane_states[128];
static long long lane_profiles[32];
static int lane_slots[128];
static long long lane_next[128];
static int lane_fired[128];
static int lane_payloads[128];
static int lane_errors[128];

static void lane_clear(void) {
  int j;
  for (j = 0; j < 128; j++) {
    lane_states[j] = (long long)neuron_state(0, 0, 0, 0);
    lane_slots[j] = 0;
  }
  for (j = 0; j < 16; j++) {
    lane_profiles[2 * j] = 0;
    lane_profiles[2 * j + 1] = 1000000;
  }
}

static int lane_run(void) {
  int errors = model_lane_update(lane_states, lane_profiles, lane_slots, lane_next, lane_fired, lane_payloads);
  model_lane_last_errors(lane_errors);
  return errors;
}

static int lane_voltage(int j) {
  int v = (int)((lane_next[j] >> 24) & 0xFFFFFF);
  return v >= 0x800000 ? v - 0x1000000 : v;
}

/* The example of the specification: a dendrite ends at v' = 600, so a soma with shift 1 adds 300 */
static void case_tree_voltage_join(void) {
  current_case = "tree_voltage_join";
  lane_clear();
  lane_profiles[2] = (long long)profile_lo(0, 0, 600, 0, 0, 0, 0);
  lane_profiles[4] = (long long)profile_lo(0, 0, 0, 0, 0, 0, 0);
  lane_profiles[5] = (long long)profile_hi(1000000, 1, 1, 0, 0);
  lane_states[0] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_states[1] = (long long)tree_state(2, 0, 100, 0, 1, 0);
  expect(lane_run(), 0, "errors");
  expect(lane_voltage(0), 600, "dendrite v'");
  expect(lane_voltage(1), 400, "soma v', 100 + 600 >>> 1");
  expect(lane_next[0], (long long)tree_state(1, 0, 600, 0, 0, 1), "dendrite keeps push");
  expect(lane_next[1], (long long)tree_state(2, 0, 400, 0, 1, 0), "soma keeps pop");

  /* The shift rounds toward minus infinity: -601 >>> 1 = -301 */
  lane_profiles[2] = (long long)profile_lo(0, 0, -601, 0, 0, 0, 0);
  lane_run();
  expect(lane_voltage(1), -201, "soma v', 100 + (-601 >>> 1)");

  /* Shift 7: -601 >>> 7 = -5, and 600 >>> 7 = 4 */
  lane_profiles[5] = (long long)profile_hi(1000000, 7, 1, 0, 0);
  lane_run();
  expect(lane_voltage(1), 95, "soma v', 100 + (-601 >>> 7)");
  lane_profiles[2] = (long long)profile_lo(0, 0, 600, 0, 0, 0, 0);
  lane_run();
  expect(lane_voltage(1), 104, "soma v', 100 + (600 >>> 7)");

  /* With the voltage join off the popped voltage is ignored */
  lane_profiles[5] = (long long)profile_hi(1000000, 1, 0, 0, 0);
  lane_run();
  expect(lane_voltage(1), 100, "soma v' with the voltage join off");

  /* The join goes into the one saturation: 8,388,000 + 1,000 + (-2,000) stays below the rail */
  lane_profiles[2] = (long long)profile_lo(0, 0, -2000, 0, 0, 0, 0);
  lane_profiles[4] = (long long)profile_lo(0, 0, 1000, 0, 0, 0, 0);
  lane_profiles[5] = (long long)profile_hi(0x7FFFFF, 0, 1, 0, 0);
  lane_states[1] = (long long)tree_state(2, 0, 8388000, 0, 1, 0);
  lane_run();
  expect(lane_voltage(1), 8387000, "soma v', one saturation of the whole sum");

  /* Bit 63 is written 0 by update */
  lane_states[1] = (long long)(tree_state(2, 0, 100, 0, 1, 0) | (1ULL << 63));
  lane_run();
  expect((lane_next[1] >> 61) & 7, 1, "soma bits 63:61");
}

/* Children A (fires) and B (quiet) under one parent with pop 2 */
static void case_tree_fire_join(void) {
  current_case = "tree_fire_join";
  lane_clear();
  /* Profile 1 fires at once: bias 2,000 over threshold 1,000, reset zero */
  lane_profiles[2] = (long long)profile_lo(0, 0, 2000, 0, 0, 0, 0);
  lane_profiles[3] = 1000;
  /* Profile 2 is quiet: v' = 600 */
  lane_profiles[4] = (long long)profile_lo(0, 0, 600, 0, 0, 0, 0);
  lane_profiles[5] = 1000000;
  lane_states[0] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_states[1] = (long long)tree_state(2, 0, 0, 0, 0, 1);
  lane_states[2] = (long long)tree_state(3, 0, 0, 0, 2, 0);

  /* AND: the parent crosses (1,000 >= 500) but B has not fired */
  lane_profiles[6] = (long long)profile_lo(0, 0, 1000, 3, 0, 1, 0);
  lane_profiles[7] = (long long)profile_hi(500, 0, 0, 1, 0);
  expect(lane_run(), 0, "errors");
  expect(lane_fired[0], 1, "child A fired");
  expect(lane_fired[1], 0, "child B fired");
  expect(lane_fired[2], 0, "AND parent fired");
  expect(lane_next[2], (long long)tree_state(3, 0, 1000, 0, 2, 0), "AND parent, not reset");

  /* AND with both children firing: graded payload 500 >> 0 saturates to 255, reset zero, refractory 3 */
  lane_states[1] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_run();
  expect(lane_fired[2], 1, "AND parent with both children fired");
  expect(lane_payloads[2], 255, "AND parent payload");
  expect(lane_next[2], (long long)tree_state(3, 3, 0, 0, 2, 0), "AND parent after its spike");

  /* OR below threshold, graded: payload 0, zero reset gives min(v', 0) */
  lane_states[1] = (long long)tree_state(2, 0, 0, 0, 0, 1);
  lane_profiles[6] = (long long)profile_lo(0, 0, -50, 4, 0, 1, 0);
  lane_profiles[7] = (long long)profile_hi(1000000, 0, 0, 2, 0);
  lane_run();
  expect(lane_fired[2], 1, "OR parent fired below threshold");
  expect(lane_payloads[2], 0, "graded payload of a forced spike");
  expect(lane_next[2], (long long)tree_state(3, 4, -50, 0, 2, 0), "OR parent at -50, zero reset");

  /* Binary payload 256; zero reset of a positive v' gives 0 */
  lane_profiles[6] = (long long)profile_lo(0, 0, 700, 4, 3, 0, 0);
  lane_run();
  expect(lane_payloads[2], 256, "binary payload of a forced spike");
  expect(lane_voltage(2), 0, "OR parent at 700, zero reset (mode 3)");

  /* Subtract and none leave v' as it is below threshold */
  lane_profiles[6] = (long long)profile_lo(0, 0, 700, 4, 1, 0, 0);
  lane_run();
  expect(lane_voltage(2), 700, "OR parent at 700, subtract reset");
  lane_profiles[6] = (long long)profile_lo(0, 0, 700, 4, 2, 0, 0);
  lane_run();
  expect(lane_voltage(2), 700, "OR parent at 700, no reset");

  /* OR with no fired child is the plain compare; fire join 3 is none */
  lane_states[0] = (long long)tree_state(2, 0, 0, 0, 0, 1);
  lane_run();
  expect(lane_fired[2], 0, "OR parent with no fired child");
  lane_states[0] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_profiles[7] = (long long)profile_hi(1000000, 0, 0, 3, 0);
  lane_run();
  expect(lane_fired[2], 0, "fire join 3 parent below threshold");

  /* A crossing with OR is an ordinary spike: subtract reset at 2,000 - 1,500 */
  lane_profiles[6] = (long long)profile_lo(0, 0, 2000, 4, 1, 0, 0);
  lane_profiles[7] = (long long)profile_hi(1500, 0, 0, 2, 0);
  lane_run();
  expect(lane_fired[2], 1, "OR parent crossing");
  expect(lane_voltage(2), 500, "OR parent after a subtract reset");

  /* The child pushes v' before its reset: A ends at 0 but its parent adds 2,000 */
  lane_profiles[6] = (long long)profile_lo(0, 0, 0, 0, 0, 0, 0);
  lane_profiles[7] = (long long)profile_hi(1000000, 0, 1, 0, 0);
  lane_run();
  expect(lane_voltage(0), 0, "child A after its reset");
  expect(lane_voltage(2), 2600, "parent adds A before its reset and B");

  /* Repeated forced spikes with subtract never wrap: a parent at the negative rail stays there */
  lane_profiles[6] = (long long)profile_lo(0, 0, -0x800000, 0, 1, 0, 0);
  lane_profiles[7] = (long long)profile_hi(0x7FFFFF, 0, 0, 2, 0);
  lane_states[2] = (long long)tree_state(3, 0, -0x800000, 0, 2, 0);
  lane_run();
  expect(lane_fired[2], 1, "forced parent at the negative rail");
  expect(lane_voltage(2), -0x800000, "forced parent stays at the rail");
}

/* Pops take the top of the stack first: C goes to P1, then P1, B and A to P2 */
static void case_tree_pop_order(void) {
  current_case = "tree_pop_order";
  lane_clear();
  lane_profiles[2] = (long long)profile_lo(0, 0, 0, 0, 0, 0, 0);
  lane_profiles[3] = (long long)profile_hi(1000000, 0, 1, 0, 0);
  lane_profiles[4] = (long long)profile_lo(0, 0, 0, 0, 0, 0, 0);
  lane_profiles[5] = (long long)profile_hi(1000000, 0, 1, 0, 0);
  lane_states[0] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_states[1] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_states[2] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_slots[0] = 1;
  lane_slots[1] = 10;
  lane_slots[2] = 100;
  lane_states[3] = (long long)tree_state(1, 0, 0, 0, 1, 1);
  lane_states[4] = (long long)tree_state(2, 0, 0, 0, 3, 0);
  expect(lane_run(), 0, "errors");
  expect(lane_voltage(3), 100, "P1 takes C");
  expect(lane_voltage(4), 111, "P2 takes P1, B and A");
}

/* A refractory parent pops, discards, and pushes its held voltage not fired */
static void case_tree_refractory(void) {
  current_case = "tree_refractory";
  lane_clear();
  lane_profiles[2] = (long long)profile_lo(0, 0, 2000, 0, 0, 0, 0);
  lane_profiles[3] = 1000;
  lane_profiles[4] = (long long)profile_lo(2048, 0, 5000, 0, 0, 0, 0);
  lane_profiles[5] = (long long)profile_hi(0, 0, 1, 2, 0);
  lane_profiles[6] = (long long)profile_lo(0, 0, 0, 0, 0, 0, 0);
  lane_profiles[7] = (long long)profile_hi(1000000, 0, 1, 2, 0);
  lane_states[0] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_states[1] = (long long)tree_state(2, 2, 777, 1000, 1, 1);
  lane_states[2] = (long long)tree_state(3, 0, 0, 0, 1, 0);
  lane_slots[1] = 5;
  expect(lane_run(), 0, "errors");
  expect(lane_fired[0], 1, "child fired");
  expect(lane_fired[1], 0, "refractory parent fired");
  expect(lane_next[1], (long long)tree_state(2, 1, 777, 505, 1, 1), "refractory parent: v held, u = 500 + 5");
  expect(lane_fired[2], 0, "grandparent, OR of a not-fired entry");
  expect(lane_voltage(2), 777, "grandparent adds the held voltage");
}

/* Stack errors: empty pops, a dropped push, leftovers, and the negative rail of a point neuron */
static void case_tree_errors(void) {
  int j;
  current_case = "tree_errors";

  /* Pop 3 from an empty stack: three errors, nothing added, and AND sees three entries not fired */
  lane_clear();
  lane_profiles[2] = (long long)profile_lo(0, 0, 1000, 0, 0, 0, 0);
  lane_profiles[3] = (long long)profile_hi(500, 0, 1, 1, 0);
  lane_states[5] = (long long)tree_state(1, 0, 0, 0, 3, 0);
  expect(lane_run(), 3, "errors of an orphan pop 3");
  expect(lane_errors[5], 3, "errors at the orphan");
  expect(lane_voltage(5), 1000, "orphan v'");
  expect(lane_fired[5], 0, "orphan under AND");

  /* Ten pushes: the tenth is dropped, and nine are left at the end */
  lane_clear();
  for (j = 0; j < 10; j++) lane_states[j] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  expect(lane_run(), 10, "errors of ten pushes");
  expect(lane_errors[9], 1, "dropped push at entry 9");
  expect(lane_errors[8], 0, "ninth push");
  expect(lane_errors[127], 9, "leftovers at the last entry");

  /* A tree whose root pushes leaves its result */
  lane_clear();
  lane_states[125] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_states[126] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_states[127] = (long long)tree_state(0, 0, 0, 0, 2, 1);
  expect(lane_run(), 1, "errors of a root that pushes");
  expect(lane_errors[127], 1, "leftover at the last entry");

  /* Design review case: threshold -2^23, v at -2^23 and u' = -10 fires as a point neuron */
  lane_clear();
  lane_profiles[2] = (long long)profile_lo(0, 0, 0, 0, 2, 0, 0);
  lane_profiles[3] = (long long)profile_hi(-0x800000, 0, 1, 1, 0);
  lane_states[0] = (long long)neuron_state(1, 0, -0x800000, -10);
  expect(lane_run(), 0, "errors");
  expect(lane_fired[0], 1, "point neuron at the negative rail");
  expect(lane_voltage(0), -0x800000, "v' at the rail");
}

/* Post-order, children largest first, from a parent and its child counts */
static int place_ternary(int levels, int first) {
  int entry = first;
  int k;
  if (levels > 1) {
    for (k = 0; k < 3; k++) entry = place_ternary(levels - 1, entry);
  }
  lane_states[entry] = (long long)tree_state(0, 0, 0, 0, levels > 1 ? 3 : 0, 1);
  return entry + 1;
}

static int place_chain(int length, int first) {
  int k;
  for (k = 0; k < length; k++) lane_states[first + k] = (long long)tree_state(0, 0, 0, 0, k ? 1 : 0, 1);
  return first + length;
}

/* 81 compartments that need 8 entries: two 40-compartment trees, each three 13s of three 4s */
static int place_eighty_one(int first) {
  int entry = place_ternary(4, first);
  entry = place_ternary(4, entry);
  lane_states[entry] = (long long)tree_state(0, 0, 0, 0, 2, 1);
  return entry + 1;
}

static void case_tree_stack_bound(void) {
  int last;
  int j;
  current_case = "tree_stack_bound";

  /* The complete ternary tree of 121 needs all 9 entries: alone no error, behind one extra entry the push at
   * its single peak, the last leaf (entry 117), is dropped, and pushes and pops then balance */
  lane_clear();
  last = place_ternary(5, 0) - 1;
  expect(last, 120, "root of the ternary tree");
  lane_states[last] &= ~(long long)(1ULL << 60);
  expect(lane_run(), 0, "errors of the ternary tree of 121");
  lane_clear();
  lane_states[0] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  last = place_ternary(5, 1) - 1;
  lane_states[last] &= ~(long long)(1ULL << 60);
  expect(lane_run(), 1, "errors of the ternary tree behind one entry");
  expect(lane_errors[117], 1, "dropped push at the last leaf");

  /* Depth order: chains of six at entries 0-5 and 6-11, the 81 at 12-92, the root at 93. The last leaf of the
   * second 40 (entry 88) finds nine entries and is dropped, and the root's third pop finds the stack empty */
  lane_clear();
  last = place_chain(6, 0);
  last = place_chain(6, last);
  last = place_eighty_one(last);
  expect(last, 93, "root of the depth-ordered tree");
  lane_states[93] = (long long)tree_state(0, 0, 0, 0, 3, 0);
  expect(lane_run(), 2, "errors of the depth-ordered tree");
  expect(lane_errors[88], 1, "dropped push");
  expect(lane_errors[93], 1, "empty pop at the root");

  /* The same tree listed largest first: the 81 at 0-80, the chains at 81-92, the root at 93, no error */
  lane_clear();
  last = place_eighty_one(0);
  last = place_chain(6, last);
  last = place_chain(6, last);
  lane_states[93] = (long long)tree_state(0, 0, 0, 0, 3, 0);
  expect(lane_run(), 0, "errors of the tree listed largest first");
  for (j = 0; j < 128; j++) expect(lane_errors[j], 0, "errors per entry");
}

/* Reverse pass: R at entry 3 over M (flagged, entry 2) over L1 (flagged, entry 0) and L2 (entry 1) */
static void case_tree_reverse_pass(void) {
  int words[128];
  int j;
  current_case = "tree_reverse_pass";
  lane_clear();
  lane_profiles[3] = (long long)profile_hi(1000000, 0, 0, 0, 1);
  for (j = 0; j < 128; j++) words[j] = 0x100 + j;
  lane_states[0] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  lane_states[1] = (long long)tree_state(0, 0, 0, 0, 0, 1);
  lane_states[2] = (long long)tree_state(1, 0, 0, 0, 2, 1);
  lane_states[3] = (long long)tree_state(0, 0, 0, 0, 1, 0);
  /* An orphan flagged push takes its own word */
  lane_states[50] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  /* Four roots of pop 3 at 124-127 push 12 words; the last three are dropped. The nine flagged pushes at 115-123
   * take them top first, and entry 114 finds the stack empty */
  for (j = 124; j < 128; j++) lane_states[j] = (long long)tree_state(0, 0, 0, 0, 3, 0);
  for (j = 114; j < 124; j++) lane_states[j] = (long long)tree_state(1, 0, 0, 0, 0, 1);
  model_reverse_pass(lane_states, lane_profiles, words);
  expect(words[0], 0x103, "flagged leaf takes the root's word");
  expect(words[1], 0x101, "unflagged leaf keeps its word");
  expect(words[2], 0x103, "flagged middle takes the root's word");
  expect(words[3], 0x103, "root keeps its word");
  expect(words[50], 0x132, "orphan keeps its own word");
  for (j = 115; j < 124; j++) expect(words[j], 0x100 + 127 - (j - 115) / 3, "flagged push under the four roots");
  expect(words[114], 0x172, "flagged push on an empty stack");
  expect(words[127], 0x17F, "root word");
}

static void cover_drain(void) {
  int kind;
  int value;
  for (kind = 0; kind < MODEL_COVER_KINDS; kind++) {
    for (value = 0; value < MODEL_COVER_VALUES; value++) model_cover_take(kind, value);
  }
}

/* Through the core: an orphan pop of 2 in lane 5 counts 2 a step, a three-compartment chain in lane 0 and one
 * with a refractory middle in lane 2 count none, and update keeps the tree bits */
static void case_tree_core_counters(void) {
  current_case = "tree_core_counters";
  quiet_array();
  poke(0, 0, WIN_STATE + 13, tree_state(0, 0, 0, 0, 2, 0) | (1ULL << 63));
  poke(0, 0, WIN_STATE + 8, tree_state(0, 0, 0, 0, 0, 1));
  poke(0, 0, WIN_STATE + 16, tree_state(0, 0, 0, 0, 1, 0));
  poke(0, 0, WIN_STATE + 2, tree_state(0, 0, 0, 0, 0, 1));
  poke(0, 0, WIN_STATE + 10, tree_state(0, 1, 0, 0, 1, 1));
  poke(0, 0, WIN_STATE + 18, tree_state(0, 0, 0, 0, 1, 0));
  cover_drain();
  run(2, NULL, 0);
  expect(model_cover_take(MODEL_COVER_COMP_ERROR, MODEL_COMP_EMPTY_POP), 4, "empty pops tallied");
  expect(model_cover_take(MODEL_COVER_COMP_ERROR, MODEL_COMP_LEFTOVER), 0, "leftovers tallied");
  expect(model_cover_take(MODEL_COVER_COMPARTMENT, 4), 2, "pop 2 tallied");
  expect(model_cover_take(MODEL_COVER_COMPARTMENT, 1), 4, "push tallied");
  expect(model_cover_take(MODEL_COVER_COMPARTMENT, 2), 4, "pop 1 tallied");
  expect(model_cover_take(MODEL_COVER_COMPARTMENT, 3), 1, "pop 1 and push, active in step 2 only");
  expect(model_cover_take(MODEL_COVER_JOIN_OUTCOME, MODEL_JOIN_REFRACTORY), 1, "refractory with pop and push");
  expect(peek(0, 0, WIN_CORE_REG + CREG_STEP_COMP_ERRORS), 2, "step compartment errors");
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), 4, "total compartment errors");
  expect(peek(1, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), 0, "total compartment errors of (1,0)");
  expect(peek(0, 0, WIN_STATE + 13), (long long)tree_state(0, 0, 0, 0, 2, 0), "orphan state, bit 63 cleared");
  expect(peek(0, 0, WIN_STATE + 8), (long long)tree_state(0, 0, 0, 0, 0, 1), "child state");
  poke(0, 0, WIN_STATE + 13, 0);
  run(1, NULL, 0);
  expect(peek(0, 0, WIN_CORE_REG + CREG_STEP_COMP_ERRORS), 0, "step compartment errors once fixed");
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), 4, "total compartment errors once fixed");
  model_core_reset(0, 0);
  poke(0, 0, WIN_TILE_CTRL, 1);
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), 0, "total compartment errors after a core reset");
}

/* Learning: dendrite 0 (axon 3, weight 100) under soma 8, which fires at epoch position 1 with the pre spike.
 * Flagged, the dendrite takes the soma's word {start 0, history bit 1}, so LTP = P(1) = 128 and the weight
 * becomes 228, and its trace closes at 128 like the soma's. Unflagged, it never fired and nothing moves. */
static void run_learn_from_root(int flagged) {
  unsigned long long image[1] = {0};
  int step;
  learning_core((128ULL << 16) | (128ULL << 8) | 128ULL);
  put_bits(image, 0, 0 | (100ULL << 10), 18);
  poke(0, 0, WIN_SYNAPSE, image[0]);
  poke(0, 0, WIN_AXON_IN + 3, axon_entry(1, 1, 0, group_desc(1, 8, 0, 0, 0, 0)));
  poke(0, 0, WIN_PROFILE + 3, profile_hi(1000000, 0, 0, 0, flagged));
  poke(0, 0, WIN_STATE + 0, tree_state(1, 0, 0, 0, 0, 1));
  poke(0, 0, WIN_STATE + 8, tree_state(0, 0, 0, 0, 1, 0));
  for (step = 1; step <= 2; step++) {
    if (step == 1) core_spike(step, 3);
    if (step == 2) poke(0, 0, WIN_STATE + 8, tree_state(0, 0, 0x7FFFFF, 0, 1, 0));
    expect(model_core_step(0, 0, step, 1, 2, 1), step == 2, "sweeps of the step");
    if (model_step_status() != 0) {
      printf("selftest %s: step %d status %d\n", current_case, step, model_step_status());
      failures++;
    }
  }
}

static void case_tree_learn_from_root(void) {
  current_case = "tree_learn_from_root";
  cover_drain();
  run_learn_from_root(1);
  expect(model_cover_take(MODEL_COVER_REVERSE_PASS, 0), 1, "reverse passes tallied");
  expect(model_cover_take(MODEL_COVER_REVERSE_PASS, 1), 1, "flagged compartments given a popped word");
  expect((peek(0, 0, WIN_SYNAPSE) >> 10) & 0xFF, 228, "dendrite weight");
  expect(peek(0, 0, WIN_POST_TRACE + 0), 128, "dendrite post trace");
  expect(peek(0, 0, WIN_POST_TRACE + 8), 128, "soma post trace");
  expect(peek(0, 0, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), 0, "compartment errors");

  current_case = "tree_learn_unflagged";
  run_learn_from_root(0);
  expect(model_cover_take(MODEL_COVER_REVERSE_PASS, 0), 0, "reverse passes with no profile flagged");
  expect((peek(0, 0, WIN_SYNAPSE) >> 10) & 0xFF, 100, "dendrite weight");
  expect(peek(0, 0, WIN_POST_TRACE + 0), 0, "dendrite post trace");
  expect(peek(0, 0, WIN_POST_TRACE + 8), 128, "soma post trace");
}

/* Generated trees: every core's compartment errors in every step are those the generator predicts, and the
 * learning network's reverse passes give flagged compartments their roots' words */
typedef struct {
  const char *name;
  int dendrites;
  int dendrite_max;
  int shape;
  int broken;
  int depth_order;
  int learning;
} tree_network_t;

static void case_tree_random_networks(void) {
  static const tree_network_t networks[] = {
      {"tree_random_rule", 70, 128, 0, 0, 0, 0},      {"tree_random_ternary", 100, 128, 1, 0, 0, 0},
      {"tree_random_chains", 60, 20, 2, 0, 0, 0},     {"tree_random_overflow", 70, 128, 0, 1, 0, 0},
      {"tree_random_empty_pop", 70, 128, 0, 2, 0, 0}, {"tree_random_leftover", 70, 128, 0, 3, 0, 0},
      {"tree_random_depth_order", 90, 128, 0, 0, 1, 0}, {"tree_random_learning", 60, 40, 0, 0, 0, 1},
  };
  int index;
  for (index = 0; index < (int)(sizeof(networks) / sizeof(networks[0])); index++) {
    const tree_network_t *network = &networks[index];
    int steps = 4;
    int writes;
    int predicted = 0;
    int fired = 0;
    int kinds = 0;
    int passes;
    int written;
    int value;
    int i;
    int x;
    int y;
    current_case = network->name;
    model_reset(2, 2, network->learning);
    cover_drain();
    gen_set_knob("dendrites", network->dendrites);
    gen_set_knob("dendrite_max", network->dendrite_max);
    gen_set_knob("dendrite_shape", network->shape);
    gen_set_knob("dendrite_break", network->broken);
    gen_set_knob("dendrite_order", network->depth_order);
    gen_set_knob("dendrite_learn_percent", 50);
    gen_set_knob("learning", network->learning);
    gen_set_knob("learn_epoch", 2);
    writes = gen_build(20 + index, 2, 2, steps);
    gen_set_knob("dendrites", 0);
    gen_set_knob("dendrite_max", 32);
    gen_set_knob("dendrite_shape", 0);
    gen_set_knob("dendrite_break", 0);
    gen_set_knob("dendrite_order", 0);
    gen_set_knob("dendrite_learn_percent", 25);
    gen_set_knob("learning", 0);
    gen_set_knob("learn_epoch", 0);
    if (writes < 0) {
      printf("selftest %s: the generator refused the network\n", current_case);
      failures++;
      continue;
    }
    for (y = 0; y < 2; y++) {
      for (x = 0; x < 2; x++) model_write(x, y, WIN_TILE_CTRL, gen_core_enabled(x, y), FULL);
    }
    for (i = 0; i < writes; i++) {
      int addr;
      long long data;
      gen_get_write(i, &x, &y, &addr, &data);
      model_write(x, y, addr, data, FULL);
    }
    for (y = 0; y < 2; y++) {
      for (x = 0; x < 2; x++) {
        model_write(x, y, WIN_CORE_REG, 1, FULL);
        predicted += gen_comp_errors(x, y);
        if (!network->broken && !network->depth_order) expect(gen_comp_errors(x, y), 0, "errors under the rule");
        if (network->broken && gen_comp_errors(x, y) == 0) expect(gen_comp_errors(x, y), 1, "errors predicted");
      }
    }
    if (network->learning) model_reg_write(REG_LEARN_EPOCH, gen_learn_epoch());
    for (i = 0; i < steps; i++) {
      int k;
      for (k = 0; k < gen_beat_count(i); k++) model_input_beat(gen_get_beat(i, k));
      model_input_beat((long long)BEAT_EOS);
    }
    model_run_start(steps, 1);
    for (i = 0; i < steps; i++) {
      model_run_step();
      if (model_step_status() != 0) {
        printf("selftest %s: step %d status %d\n", current_case, model_step(), model_step_status());
        failures++;
      }
      for (y = 0; y < 2; y++) {
        for (x = 0; x < 2; x++) {
          expect(peek(x, y, WIN_CORE_REG + CREG_STEP_COMP_ERRORS), gen_comp_errors(x, y), "step compartment errors");
          expect(peek(x, y, WIN_CORE_REG + CREG_TOTAL_COMP_ERRORS), (long long)gen_comp_errors(x, y) * (i + 1),
                 "total compartment errors");
          fired += model_step_fired(x, y);
        }
      }
    }
    for (value = 0; value < 24; value++) kinds += model_cover_take(MODEL_COVER_COMPARTMENT, value) != 0;
    passes = model_cover_take(MODEL_COVER_REVERSE_PASS, 0);
    written = model_cover_take(MODEL_COVER_REVERSE_PASS, 1);
    printf("selftest %s: %d errors a step predicted, %d fired, %d of 24 join and stack kinds, %d reverse passes "
           "writing %d words\n",
           current_case, predicted, fired, kinds, passes, written);
    if (fired == 0) {
      printf("selftest %s: nothing fired\n", current_case);
      failures++;
    }
    if (network->learning) {
      expect(passes, 8, "reverse passes of two epochs in four cores");
      if (written == 0) expect(written, 1, "flagged compartments given their roots' words");
    }
  }
}

int model_selftest(void) {
  failures = 0;
  case_empty_axon();
  case_local_tree();
  case_delay_ring();
  case_width_change();
  case_rails();
  case_addresses();
  case_random_networks();
  case_learn_example();
  case_learn_latch();
  case_learn_clamps();
  case_learn_random_network();
  case_tree_voltage_join();
  case_tree_fire_join();
  case_tree_pop_order();
  case_tree_refractory();
  case_tree_errors();
  case_tree_stack_bound();
  case_tree_reverse_pass();
  case_tree_core_counters();
  case_tree_learn_from_root();
  case_tree_random_networks();
  model_reset(2, 2, 0);
  return failures;
}

#ifdef CHW_MODEL_SELFTEST_MAIN
int main(void) {
  int result = model_selftest();
  printf("%s refmodel_selftest: %d failures\n", result ? "FAIL" : "PASS", result);
  return result ? 1 : 0;
}
#endif

#ifdef __cplusplus
}
#endif
