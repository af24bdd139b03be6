Reduction ALU
=============

``erm_alu`` combines two 1,024-bit lines element by element for the combine
path. A line goes in with its datatype, operation and flush flag, and the
result comes out exactly ``ALU_STAGES`` (6) cycles later with the tag it went
in with. There is no ready signal, and a new line can enter every cycle. The
left operand is the lower rank's, and the order matters for NaNs, for equal
values in MIN and MAX, and for nothing else.

The arithmetic rules themselves are those of *Interface specification*,
section "Datatypes and arithmetic". This page explains how the hardware
carries them out.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 18 50

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``cmb_alu_valid``
     - in
     - ``logic``
     - A line enters in this cycle.
   * - ``cmb_alu_ctl``
     - in
     - ``erm_alu_ctl_t``
     - Datatype, operation and flush to zero of the line.
   * - ``cmb_alu_left``, ``cmb_alu_right``
     - in
     - ``line_t``
     - Operands, left is the lower rank.
   * - ``cmb_alu_tag``
     - in
     - ``erm_alu_tag_t``
     - Carried unchanged to ``alu_cmb_tag``.
   * - ``alu_cmb_valid``
     - out
     - ``logic``
     - ``cmb_alu_valid`` delayed by six cycles.
   * - ``alu_cmb_result``, ``alu_cmb_tag``
     - out
     - ``line_t``, ``erm_alu_tag_t``
     - Result and tag of that line, straight from flops.

The first stage computes from the input ports without an input register, so
``erm_combine`` must drive all ``cmb_alu_*`` signals from its own flops.

Lanes
-----

The line is cut into lanes of one width, and each width has its own array of
lane units. The array is picked at the input from the datatype, and only that
array's stage registers are loaded, so the others hold still. The builds are
made with ``generate``: the AI build contains no FP64 or integer hardware, and
the HPC build no half-width lanes.

.. list-table::
   :header-rows: 1
   :widths: 14 34 16 36

   * - Array
     - Lane unit
     - Lanes
     - Datatypes (build)
   * - FP64
     - ``erm_alu_fadd``, 11 exponent and 52 fraction bits
     - 16 x 64 bits
     - FP64 (HPC)
   * - FP32
     - ``erm_alu_fadd``, 8 and 23
     - 32 x 32 bits
     - FP32 (both)
   * - Half
     - ``erm_alu_fadd``, 5 and 10, second format 8 and 7
     - 64 x 16 bits
     - FP16, BF16 (AI)
   * - Integer
     - ``erm_alu_int``
     - 8 x 128 bits
     - INT32, UINT32, INT64, UINT64 and the pairs (HPC)

An integer lane holds four 32-bit elements, two 64-bit elements, two INT32
pairs or one INT64 pair. The datatypes and operations each build supports are
listed below with the array that serves them.

.. list-table::
   :header-rows: 1
   :widths: 10 26 44 20

   * - Build
     - Datatype
     - Operations
     - Array
   * - HPC
     - FP64
     - SUM, MIN, MAX
     - FP64
   * - HPC
     - FP32
     - SUM, MIN, MAX
     - FP32
   * - HPC
     - INT32, INT64
     - SUM, MIN, MAX, BAND, BOR, BXOR, LAND, LOR, LXOR, MINLOC, MAXLOC
     - Integer
   * - HPC
     - UINT32, UINT64
     - SUM, MIN, MAX, BAND, BOR, BXOR, LAND, LOR, LXOR
     - Integer
   * - AI
     - FP32
     - SUM, MIN, MAX
     - FP32
   * - AI
     - FP16, BF16
     - SUM, MIN, MAX
     - Half

Admission refuses every other combination, so it should never reach the ALU.
If one does, no array is loaded and the result line is zero.

Pipeline
--------

A floating-point lane spreads the sum over the six stages as follows. The
integer lanes compute their result in stage 1 and hold it to stage 5, and in
stage 6 the result of the chosen array is registered for every lane type.

.. list-table::
   :header-rows: 1
   :widths: 8 92

   * - Stage
     - Floating-point lane
   * - 1
     - Classify both operands, flush subnormal inputs, compare magnitudes and
       put the larger one first, take the exponent gap, and choose any result
       that does not need the adder (NaN, infinity, MIN, MAX).
   * - 2
     - Shift the smaller significand right by the gap, keeping a guard, a
       round and a sticky bit.
   * - 3
     - Add, or subtract when the signs differ. The result is never negative
       because the larger magnitude leads.
   * - 4
     - Count leading zeros and work out the normalising shift and exponent.
   * - 5
     - Normalise, then cut the significand at the rounding position of the
       format into kept bits, a round bit and a sticky bit.
   * - 6
     - Round to nearest even, go to infinity on overflow, flush a subnormal
       result, and register the line.

The split keeps each stage to about one carry chain. The longest are the
57-bit FP64 add in stage 3 and the magnitude compare in stage 1, and both
meet the 2.5 ns cycle at the slow corner after synthesis.

Floating point as implemented
-----------------------------

**Rounding.** After stage 5 we hold the kept bits with exponent and fraction
side by side, a round bit and a sticky bit. We round up when the round bit is
set and either the sticky bit or the last kept bit is set, and the increment
runs over exponent and fraction together. A carry out of the fraction then
bumps the exponent, a subnormal can become the smallest normal, and the
largest finite value becomes infinity without a separate path. For example,
FP32 1.0 + 2^-24 (0x3F800000 + 0x33800000) is an exact tie with an even last
bit and stays 0x3F800000, while 0x3F800001 + 0x33800000 rounds up to
0x3F800002.

**Subnormals.** Subnormal operands enter with exponent 1 and a zero hidden
bit. The normalising shift in stage 4 is limited so the exponent never drops
below 1, which leaves a subnormal result with a zero in the hidden bit and an
exponent field of 0. Such results come from cancellation or from two small
operands and are always exact.

**Flush to zero.** With the flag, stage 1 clears the fraction of every operand
whose exponent field is zero, so the rest of the lane sees a signed zero. MIN
and MAX then return the flushed operand. Stage 6 replaces a result whose
exponent field is zero after rounding with zero of the same sign, so a value
that rounds up to the smallest normal is kept.

**NaN and infinity.** Stage 1 checks the left operand for a NaN first, then
the right one, and returns that operand with its quiet bit set. An infinity
plus an infinity of the other sign returns the canonical NaN of the format,
and any other sum with an infinity returns that infinity. These results ride
through the pipeline beside the adder and replace its output in stage 6.

**Zero signs.** A nonzero sum takes the sign of the larger magnitude. A zero
sum from a subtraction (x + (-x), or +0 + -0) is +0, and a zero sum from an
addition keeps the common sign, so -0 + -0 = -0.

**MIN and MAX.** Stage 1 orders the operands by sign and magnitude with -0
below +0 and picks the right operand only when it is strictly smaller (MIN)
or larger (MAX), so equal values return the left operand.

**FP16 and BF16.** Both formats share the half lane. Stage 1 widens either
format to an internal one with an 8-bit exponent and a 10-bit fraction. The
exponent is zero-extended, which works because a sum depends only on the
difference of exponents, and a BF16 fraction is padded with three zero bits.
The format only matters where the exponent is all ones (NaN, infinity,
overflow) and in stage 5, which cuts a BF16 result three bits higher, so
each add is rounded once in its own format.

**FP8 collectives.** The ALU never sees an FP8 element. An FP8 collective
is widened to FP32 as it enters the engine and narrowed only on its way to a
narrowed destination, by the conversion units of *Unit interfaces*, section
"FP8 conversion units", so its combines are to reach the ALU as ordinary
``DT_FP32`` lines with the collective's flush flag. Until those units are
wired, FP8 commands end with ``UNSUPPORTED`` and never get this far. An FP8
code in ``cmb_alu_ctl`` is a combination that no build supports and gives a
zero result.

Integers as implemented
-----------------------

An integer lane works as two 64-bit slices of two 32-bit words. The sum of
the low word carries into the high word only for 64-bit elements. For the
compare, each word gives a less-than that is signed or unsigned by datatype,
and a 64-bit value orders by its high word first and by its low word, always
unsigned, on a tie. MINLOC and MAXLOC use the word compares for INT32 pairs
(value in the low word, index in the high word) and the slice compares for
an INT64 pair (value in the low slice, index in the high slice).

Verification
------------

The unit test ``tb_alu`` in ``dv/unit/alu`` runs for both builds, as listed
in ``tests.txt`` (a line may end in ``+define+ERM_BUILD_AI``). It drives
directed corner cases, stored vectors and random lines, back to back and with
gaps, and checks every result line, its tag and the six-cycle latency. The
reference in ``tb_alu_model_pkg.sv`` forms each float sum exactly as an
integer of up to 2,112 bits and rounds it once. It shares no code or method
with the lane units.

The stored vectors in ``dv/tests/cases/alu/vectors.hex`` come from
``dv/unit/alu/gen_vectors.py``. It takes FP64, FP32 and FP16 results from
softfloatpy and BF16 results from ml_dtypes, which it checks against an FP32
add in softfloatpy rounded once to BF16. Integer results come from Python
integers. The NaN, flush and MIN/MAX rules are applied by the script itself,
because neither library follows them. To regenerate or check the file, from
the repository root:

::

   python3 -m venv build/alu/venv
   build/alu/venv/bin/pip install softfloatpy ml-dtypes
   build/alu/venv/bin/python dv/unit/alu/gen_vectors.py          # rewrite
   build/alu/venv/bin/python dv/unit/alu/gen_vectors.py --check  # compare

The checker ``erm_alu_chk`` asserts the fixed latency in both directions, the
tag passthrough, a zero result for combinations the build lacks, exact
bitwise operations, and a known result for known inputs.
