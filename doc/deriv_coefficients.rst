Differentiator coefficients
===========================

The differentiator computes
``x'[n] = floor((Σ C_i · (x[n+i] − x[n−i]) + 2^13) / 2^14)`` with
HALF = (TAPS − 1)/2 integer coefficients. Its response is
``H(ω) = j · 2 Σ C_i sin(iω) / 2^14``, and we want it to follow the ideal
jω from 0 to 0.46 fs, which covers the highest tone of the five-tone test
set at 937/2048 fs. The figure of merit is the relative gain error
``|H(ω)/(jω) − 1|``, which is real because the filter is antisymmetric.

Method
------

Every table comes from scripts/gen_deriv_coef.py, which is deterministic.

* We first find the real-valued minimax coefficients over 0 to 0.46 fs by
  Lawson's iteratively reweighted least squares on a grid of
  801 frequencies (4000 iterations). Its largest error is
  listed as the unquantized optimum.
* The coefficients are then fixed to integers one at a time, from C_HALF
  down to C_1. For each we try integers with the fewest canonical signed
  digits (CSD) first, nearest first, and refit the coefficients that are
  still free. The first value whose refit error stays within a growing
  allowance is kept. The allowance ends at 5 % above the
  unquantized optimum.
* The final integer table is checked on a grid of
  46001 frequencies, and the generator asserts that ``Σ 2|C_i| < 2^17``.

Few CSD digits matter because the RTL forms each product by shift-adds, one
row of the carry-save tree per digit. Fixing the last tap first leaves C_1,
whose weight in the low-frequency gain is smallest, for the final
correction.

Coefficients
------------

Each row is one table, C_1 first.

====  =====  =====  ====  =====  ====  =====  ====  =====  ====  ====  ====  ====  ====  ====  ====
TAPS  C_1    C_2    C_3   C_4    C_5   C_6    C_7   C_8    C_9   C_10  C_11  C_12  C_13  C_14  C_15
====  =====  =====  ====  =====  ====  =====  ====  =====  ====  ====  ====  ====  ====  ====  ====
15    16256  -7872  4992  -3456  2624  -2688  1504
17    16224  -7872  4992  -3520  2560  -1984  2016  -1088
19    16224  -7920  5024  -3520  2576  -1920  1504  -1504  832
21    16240  -7920  5056  -3568  2624  -1984  1496  -1160  1152  -624
23    16256  -7920  5064  -3584  2656  -2016  1536  -1168  904   -876  476
25    16248  -7936  5100  -3616  2692  -2048  1568  -1208  920   -708  672   -360
27    16260  -7952  5104  -3632  2720  -2080  1604  -1240  950   -722  552   -516  272
29    16268  -7966  5126  -3656  2748  -2112  1640  -1280  992   -760  576   -440  400   -208
31    16278  -7978  5144  -3680  2768  -2136  1668  -1312  1031  -800  612   -464  348   -308  159
====  =====  =====  ====  =====  ====  =====  ====  =====  ====  ====  ====  ====  ====  ====  ====

The CSD digits of each coefficient are:

====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ====  ====  ====  ====  ====  ====
TAPS  C_1  C_2  C_3  C_4  C_5  C_6  C_7  C_8  C_9  C_10  C_11  C_12  C_13  C_14  C_15
====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ====  ====  ====  ====  ====  ====
15    2    3    3    3    3    3    3
17    3    3    3    3    2    2    2    2
19    3    3    4    3    3    2    3    3    3
21    3    3    3    3    3    2    4    3    2    3
23    2    3    4    2    4    2    2    3    3    4     3
25    3    2    4    3    4    1    3    4    4    4     3     4
27    3    3    3    4    4    2    4    4    4    5     3     2     2
29    4    4    4    4    5    2    5    2    2    3     2     3     3     3
31    5    5    4    4    5    4    4    3    3    3     4     3     4     4     3
====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ====  ====  ====  ====  ====  ====

Accuracy
--------

The largest relative gain error over 0 to 0.46 fs and the error at
0.45 fs are the accuracy bounds of the differentiator. The unquantized
optimum is given for comparison.

====  ======  =============  ================  ===================  ============
TAPS  Digits  Largest error  Error at 0.45 fs  Unquantized optimum  ``Σ 2|C_i|``
====  ======  =============  ================  ===================  ============
15    20      1.2458e-01     9.0991e-03        1.1912e-01           78784
17    20      9.0953e-02     2.5124e-02        8.7753e-02           80512
19    27      6.7613e-02     2.9296e-02        6.4971e-02           82048
21    29      5.0434e-02     3.2558e-02        4.8313e-02           83648
23    32      3.7497e-02     2.8345e-02        3.6051e-02           84912
25    39      2.8230e-02     2.4679e-02        2.6991e-02           86152
27    43      2.1065e-02     1.9176e-02        2.0259e-02           87208
29    46      1.5873e-02     1.5345e-02        1.5238e-02           88344
31    58      1.1978e-02     1.1312e-02        1.1486e-02           89372
====  ======  =============  ================  ===================  ============

These figures hold for the exact response. A testbench that checks them on
the integer output allows a margin of 1/2 LSB for the output rounding, on top
of the bound times the ideal amplitude A·ω. The rounding of the input (the
test tone itself, and the shift of the x'' stage) adds at most 1/2 input LSB
per sample, which reaches the output with a gain of at most ``Σ 2|C_i| / 2^14``,
so it is allowed for separately with that gain.
