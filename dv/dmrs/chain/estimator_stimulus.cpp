// the estimator's stimulus under a name of its own, beside the engine's chain stimulus
#include "dmrs/tb/stimulus.cpp"
