from .labels import points, labels, layer_bits
from .channel import rayleigh, to_real, qr_nonnegative, noise_variance, symbol_energy
from .quantize import Build, Context, quantize_context
from .ml_search import MlSearch
from .case_file import write_case, read_case
