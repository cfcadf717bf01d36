from .arith import dematch, extreme_inputs, extreme_outputs, inverse, match, shift_bounds, shift_count, size, walk
