from .arith import dematch, inverse, match, shift_bounds, shift_count, size, walk
