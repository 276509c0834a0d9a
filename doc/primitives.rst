Morwong-PHY primitives and build
================================

The primitives are the SECDED encoder and decoder, the reset synchronizer and the
single-port RAM wrapper. Every unit that stores trims uses them, so their rules are
set here once. The port lists are in *Morwong-PHY units and internal interfaces*,
Primitives, and the code itself in *Morwong-PHY interface specification*, SECDED
code.

SECDED encoder and decoder
--------------------------

Both are combinational. They share one constant table of position masks (mask
``k`` selects the Hamming positions whose index has bit ``k`` set) and one table of
data-bit positions. The encoder places the data, forms the five check bits from
the masks and sets ``c[0]`` to the parity of ``c[21:1]``. The decoder forms the
syndrome with the same masks and the overall parity over all 22 bits.

The specification gives the outcome of each syndrome and parity. We also fixed
what the outputs carry in each case:

============================ ==================== ==================== ====================== ==========================
Case                         ``dec_err_single``   ``dec_err_double``   ``dec_codeword_out``   ``dec_data_out``
============================ ==================== ==================== ====================== ==========================
clean                        0                    0                    input                  data bits of the input
single error (``c[0]`` too)  1                    0                    input, bit corrected   data bits, corrected
uncorrectable                0                    1                    input, unchanged       data bits of the input
============================ ==================== ==================== ====================== ==========================

The two flags are never high together. Returning the uncorrected data on an
uncorrectable word matches the APB rule for such reads.

Reset synchronizer
------------------

``mrw_rst_sync`` is two flops with ``rst_n_async`` on their asynchronous clear.
The first flop loads 1 and the second loads the first, so ``rst_n_sync`` goes low
at once and rises on the second rising edge after ``rst_n_async`` rises. There is
no test-mode bypass.

RAM wrapper
-----------

``mrw_ram_sp`` takes ``clk`` and ``rst_n`` besides the ``ram_*`` ports, as every
unit does. A read (``ram_en`` high, ``ram_we`` low) returns the word in the next
cycle. We made these choices where the interface leaves the output undefined:

* A write does not change ``ram_rdata``. The flop build holds the last read word,
  and the macro model shows unknown values after a write or an idle cycle, as the
  macro gives no such promise.
* The read register of the flop build is reset to zero. The array is not reset.
* An address at or above ``DEPTH`` is not checked, and its result is undefined.

Arrays of up to 4,096 bits are flops. Larger arrays become a behavioural array in
the default build, and SRAM macros when ``MRW_MACROS`` is defined. We use one macro
size, ``fakeram7_256x32``, tiled by depth into rows of 256 words and by width into
columns of 32 bits, with the unused top bits tied to zero. The row of a read is
registered to steer the output multiplexer in the next cycle.

=============================== ======== ==========================
Array                           Bits     Macros
=============================== ======== ==========================
256 x 22 (default shadow bank)  5,632    1
1,024 x 22 (8 set points, L 4)  22,528   4
=============================== ======== ==========================

The simulation model ``rtl/sim/fakeram7_256x32.sv`` has the macro's pins and its
one-cycle registered read. It is listed in ``rtl/mrw_sim.f``, which also defines
``MRW_MACROS``. The default file list ``rtl/mrw.f`` stays free of macros.

Build
-----

The Makefile runs from the repository root. ``make all`` runs lint, the test list
and the elaboration checks in that order, and each target stops with a non-zero
exit code when a tool, a listed file or an expected line of output is missing.
The tool commands of the simulator and of synthesis live in ``tools/``, whose
README names the tool of each step.

============= =================================================================
Target        What it runs
============= =================================================================
``lint``      Verilator ``-Wall`` and slang with warnings as errors, on
              ``mrw_top`` in the default build, the macro build and the
              parameter corners ``min`` (1, 1, 32, 2) and ``max`` (4, 4, 256, 8)
``test``      every line of ``dv/tests/tests.txt``, in parallel, logs in
              ``build/test``
``elab``      the synthesis lint of ``mrw_top`` with latches, loops, undriven and
              multiply driven nets refused, on the default and the macro build
============= =================================================================

A test passes when the simulator exits 0 and prints ``TEST PASSED`` alone on a
line and no line containing ``TEST FAILED``. The runner prints ``PASS``, ``FAIL``,
``XFAIL`` or ``XPASS`` for each run, then the count of expected failures, then
the closing line ``test: N passed, N failed``. An ``XPASS`` counts as passed and
does not fail the target, so a fixed test shows up without breaking the build.
The format of a line and its flags are described at the top of the test list.

``TOP``, ``RTL_F``, ``TESTS``, ``TB_DIR`` and ``BUILD`` can be set on the make
command line to run the same targets on another file list or top.

The elaboration check counts every warning of the synthesis lint as a finding,
so it fails on warnings as well as on errors.

Smoke test
----------

``secded_smoke`` (testbench ``mrw_secded_tb``) checks both primitives against a
reference model written from the code definition, not from the RTL tables. It
encodes all 65,536 data words, decodes every word with each of its 22 single-bit
flips and each of its 231 double-bit flips, and decodes all 4,194,304 possible
22-bit inputs against the reference decoder. It counts its checks and fails if
the count differs from the planned sweep.
