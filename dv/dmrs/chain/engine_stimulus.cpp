// the engine's chain stimulus under a name of its own, beside the estimator's
#include "chain/stimulus.cpp"
