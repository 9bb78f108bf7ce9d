#include "bly_model.h"
#include "bly_model_int.h"

/* Initial context states of the model, for snapshots taken at the start of a slice */
int trellis_tu_initial_state(int index) {
  bly_states_t states;
  bly_states_init(&states);
  return index < NUM_CONTEXTS ? states.state[index] : 0;
}
