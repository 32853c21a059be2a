#ifndef GD_PLANT_H
#define GD_PLANT_H

#ifdef __cplusplus
extern "C" {
#endif

#define GD_PLANT_MAX_CHAINS 64
#define GD_PLANT_MAX_OBS 2
#define GD_PLANT_ORDERS 7
#define GD_PLANT_TAPS 3
#define GD_PLANT_NO_TEMPERATURE (-2048)

/* set-up, once per run; 0 on success */
int gd_plant_init(int num_chains, int num_obs, int seed, int latency, int loop_delay,
                  const char *outdir);

/* per cycle: the samples at the last rising edge, then one step */
void gd_plant_set_input(int chain, int data);
void gd_plant_set_index(int index);
void gd_plant_set_dac(int chain, int data);
void gd_plant_step(int obs_sel, int obs_en);
int gd_plant_obs(int input);

/* PA temperature of a chain in 1/8 degree C, from the next step on; GD_PLANT_NO_TEMPERATURE
   (the port's 0x800) or the reference temperature keep the drawn PA */
void gd_plant_set_temperature(int chain, int value);

/* receiver gain as a multiple of its drawn value, from the next step on */
void gd_plant_set_rx_scale(double scale);

/* LENGTH samples to outdir/NAME.txt from the first whose input has FIRST_INDEX (-1 for the
   next); 0 on success */
int gd_plant_dump(const char *name, int length, int first_index);
int gd_plant_dump_busy(void);
int gd_plant_cycle(void);
int gd_plant_finish(void);

#ifdef __cplusplus
}
#endif

#endif
