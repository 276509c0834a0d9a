Trim driver
===========

The trim driver holds the active bank: the defined words of the active set
point, ``21 * L + 4`` per channel, each a 22-bit SECDED codeword in flops
(``active_cw_q[ch][word]``). Every word has its own decoder, so every word is
checked in every cycle. The trim bus, the engines' trim reads, the active
window and the mirror walker all see the decoded values. Deltas start from
the decoded, corrected value.

Words are numbered in slot order. Lane 0 holds words 0 to 24 (slots 0 to 24,
its 21 lane words followed by CA_DLY, CA_VREF, WR_VREF and OSC_BASE), and
lane ``l >= 1`` holds words ``25 + 21 * (l - 1)`` to ``45 + 21 * (l - 1)``
(slots ``32 * l`` to ``32 * l + 20``). A testbench that flips a bit of a word
uses this index.

Ports
-----

The port list is the one in *Morwong-PHY units and internal interfaces*,
sections "Engine boundary" and "Around the engines", with the register-file
ports below in place of ``drv_regs_sbe``. The parameters are ``NUM_CH``,
``LANES_PER_CH``, ``TAPS_PER_UI`` and ``NUM_FSP`` (unused here).

====================== === ===== ===============================================
Port                   Dir Width Meaning
====================== === ===== ===============================================
``drv_regs_sbe_count`` out 8     words corrected in one cycle, saturated at 255
``drv_regs_delta_sat`` out 1     pulse, a delta saturated one of its words
====================== === ===== ===============================================

Word update
-----------

In every cycle each word takes at most one new codeword, chosen from these
sources, highest first:

#. default load of its channel
#. bulk load of its slot
#. training write
#. delta
#. in-place correction

Every source is decided in the cycle it is presented and lands at the clock
edge that ends that cycle, so the word holds the new codeword in the next
cycle and the trim bus follows one cycle later.

The update window is applied last. Each word's codeword is formed as if the
window were closed, and the window then only selects the delta codeword,
because ``dfi_drv_win_open`` follows ``dfi_phyupd_ack`` in the same cycle.

================================== ========= ============= ==============
Event in cycle ``t``               Word      Trim bus      Dirty bit
================================== ========= ============= ==============
training write or delta            ``t + 1`` ``t + 2``     ``t + 1``
default load                       ``t + 1`` ``t + 2``     cleared
bulk word presented by the store   ``t + 1`` ``t + 2``     cleared
single-bit error seen              ``t + 1`` unchanged     unchanged
================================== ========= ============= ==============

Default load
~~~~~~~~~~~~

A channel is loaded when ``safe_drv_load_dflt`` is high (every channel) or
``dfi_drv_load_dflt`` is high with its bit of ``dfi_drv_load_ch_mask`` set.
Every defined word of the channel takes ``regs_drv_dflt[kind]``, or
``KIND_RESET_VALUE[kind]`` where ``regs_drv_dflt_ue[kind]`` is set. One encoder
per kind is shared by every word. ``drv_dfi_load_done`` pulses in the next
cycle for a ``dfi_drv_load_dflt`` request. If any default used was
uncorrectable, ``drv_safe_dflt_ue`` is valid in the next cycle with the active
set point, the lowest loaded channel and the lowest such kind as the index.

Bulk load
~~~~~~~~~

``dfi_drv_load_bulk`` in cycle ``b`` gives ``drv_store_bulk_req`` in cycle
``b + 1`` with ``drv_store_bulk_fsp = dfi_drv_active_fsp`` sampled in cycle
``b``. Each cycle with ``store_drv_bulk_valid`` writes
``store_drv_bulk_cw[ch]`` into the word of slot ``store_drv_bulk_slot`` in
every channel. ``drv_dfi_load_done`` pulses the cycle after
``store_drv_bulk_done``.

Training write
~~~~~~~~~~~~~~

A write on ``eng_drv_trim_wr`` is taken when ``valid``,
``dfi_drv_train_open`` and not ``safe_drv_freeze``, with a channel below
``NUM_CH``, a slot in a lane below ``L`` and a defined slot. Other writes are
ignored. The words written are:

=============== =================================================================
Mode            Words
=============== =================================================================
``TWR_WORD``    the word of ``slot``
``TWR_LANE``    every word of the slot's kind in the slot's lane
``TWR_CHANNEL`` every word of the slot's kind in every lane of the channel
=============== =================================================================

Mode value 3 is ignored. The data is encoded once and written to every word
hit.

Delta
~~~~~

A step on ``eng_drv_delta`` is taken when ``valid``,
``dfi_drv_win_open[ch]`` and not ``safe_drv_freeze``, for a channel below
``NUM_CH`` and a lane below ``L``, and when none of the words it would write
is bad (see Uncorrectable words). With ``gate = 0`` the step is added to the
eight WR_DQ words and the WR_OFS word of the lane, and with ``gate = 1`` to
the GATE word and the GATE_OFS word. Only one lane moves per cycle, so one
shared datapath of eight delay adders and one offset adder serves every lane.

The engine picks the lane from the channels whose window is open in the same
cycle, so the lane arrives late and the datapath is built around it:

* the operands are picked by an AND-OR of one-hot lane selects;
* each delay adder encodes its three outcomes (no carry, borrow, carry) in
  parallel with the compares that choose one, and the offset adder has one
  encoder;
* whether the delta changes a word, which sets its dirty bit, is found from
  the word and the saturation flags rather than by comparing the sum. A word
  is left as it is when the step is 0 (for a delay word only if its tap field
  is below ``T``), or when the add saturates at the value the word already
  holds.

A delay word is added in split form. With ``sum = tap + step`` as a signed
value:

* ``sum < 0`` borrows: ``{ui - 1, sum + T}``, or ``{0, 0}`` when ``ui`` is 0;
* ``sum >= T`` carries: ``{ui + 1, sum - T}``, or ``{255, T - 1}`` when
  ``ui`` is 255;
* otherwise ``{ui, sum}``.

A word whose tap field is already ``T`` or more (only software can write one)
gets one carry and is not normalised further. Offset words are signed 16-bit
values and saturate at ``0x7FFF`` and ``0x8000``. The two saturating cases of
the delay add and the two of the offset add raise ``drv_regs_delta_sat`` in
the next cycle, for a delta that was taken. Only the words the delta writes
count, so for a gate delta the seven unused delay adders are ignored.

Delta unit
~~~~~~~~~~

The lane check, the shared adders and the flags above sit in
``mrw_trim_delta``, which holds no flops. The driver keeps the word update,
so the priority of the sources, the late window select and the dirty bits
stay in one place. Words are passed as flat vectors in word order, and the
unit finds each word's kind and lane from the slot table that the driver
passes as the parameter ``WORD_SLOT``.

========================== === =========================== ===================================================
Port                       Dir Type                        Meaning
========================== === =========================== ===================================================
``drv_delta_req``          in  trim_delta_t                ``eng_drv_delta``
``drv_delta_freeze``       in  logic                       ``safe_drv_freeze``
``drv_delta_win_open``     in  [NUM_CH-1:0]                ``dfi_drv_win_open``
``drv_delta_word_data``    in  trim_data_t [NUM_CH][WORDS] decoded data of every word
``drv_delta_word_bad``     in  [NUM_CH][WORDS]             the word is uncorrectable or poisoned
``delta_drv_target``       out [NUM_CH][WORDS]             the delta writes the word if its window is open
``delta_drv_cw``           out trim_cw_t [NUM_CH][WORDS]   new codeword of each target word
``delta_drv_word_sat``     out [NUM_CH][WORDS]             the add saturated for that word
``delta_drv_at_limit``     out [NUM_CH][WORDS]             the word already holds a saturation value
``delta_drv_zero_holds``   out [NUM_CH][WORDS]             a zero step leaves the word as it is
``delta_drv_step_zero``    out logic                       the step is 0
``delta_drv_sat``          out logic                       a target word in an open window saturated
========================== === =========================== ===================================================

Correction
~~~~~~~~~~

A word whose decoder sees a single-bit error is rewritten in the same cycle
with the corrected codeword, unless another source writes it. The decoded data
does not change, so the trim bus does not change either. A poisoned word is
not corrected.

``drv_regs_sbe_count`` counts the words with a single-bit error, poisoned
words excepted. The count is split over two register stages, a count per
channel and then the total, so a correction seen in cycle ``t`` appears on the
port in cycle ``t + 2``. The total is clamped at 255, which changes nothing in
the saturating 8-bit field it feeds.

Uncorrectable words
~~~~~~~~~~~~~~~~~~~

A word whose decoder finds it uncorrectable sets its poison flag
(``poison_q[ch][word]``), and only a default or bulk load of the word clears
it. A word is bad while it is uncorrectable or poisoned. A bad word is not
taken by a training write, not corrected, and its trim-bus output holds.
A delta is dropped for the whole lane when any word it would write is bad,
so the lane does not end up with some delays moved and others not.

The flag is needed because a further upset of an uncorrectable word can make
it decode as a single-bit error. Without the flag the correction would then
write the wrong data and the trim bus would take it.

``drv_safe_active_ue`` is registered and valid in every cycle after one in
which a word is bad, with the active set point, and the lowest channel and
slot that fail. The lowest bad word is picked by a balanced tree of 2:1
selects rather than a priority chain, so the pick fits in one cycle with
the decoders. The mirror walker sends a poisoned word's codeword as it is
stored, so the shadow copy sees the error too and does not take miscorrected
data.

Trim bus
--------

Every trim bus output is a flop loaded in every cycle from its word's decoded
data. The receiver Vref output takes bits 6:0. In reset the outputs show the
reset value of their kind, and the active words hold the encoded reset values.

=================================== =============================
Output                              Slot
=================================== =============================
``trim_ca_dly[ch]``                 21
``trim_wl_dqs[ch][l]``              ``32 l + 16``
``trim_gate[ch][l]``                ``32 l + 17``
``trim_rd_vref[ch][l]``             ``32 l + 18``, bits 6:0
``trim_rd_dq[ch][l][b]``            ``32 l + b``
``trim_wr_dq[ch][l][b]``            ``32 l + 8 + b``
=================================== =============================

Reads
-----

``eng_drv_trim_rd`` in cycle ``t`` gives the decoded data of ``(ch, slot)``
on ``drv_eng_trim_rd_data`` in cycle ``t + 1``. The output holds between
reads. ``regs_drv_rd_ch`` and ``regs_drv_rd_slot`` are read in every cycle in
the same way onto ``drv_regs_rd_data``. A read sees the word as it is in
cycle ``t``, so it does not yet see a write issued in the same cycle. An
undefined slot reads 0.

Mirror walker
-------------

Every word has a dirty bit. It is set by a training write or delta that
changes the word's decoded value, and on every defined word by
``dfi_drv_mirror_all``. A write of the value the word already holds leaves
the bit alone. A default or bulk load clears the bits of the words it writes.
``dfi_drv_mirror_all`` wins over a load in the same cycle.

For each channel the walker offers the lowest dirty word, combinationally
from the dirty bits: ``drv_store_mir_valid[ch]``, its slot and its corrected
codeword, with ``drv_store_mir_fsp = dfi_drv_active_fsp``. When
``store_drv_mir_ready[ch]`` is high the word's dirty bit is cleared at the end
of the cycle, unless the word is changed in the same cycle, in which case it
stays set and the new value is mirrored later. One word per channel can be
mirrored every cycle. ``drv_dfi_mirror_idle`` is high when no dirty bit is
set.

Checks
------

The bound checker asserts that a channel's trim bus changes only two cycles
after a cycle with a training write, a bulk word, a default load or a delta
in an open window on that channel, or a safe-state default load, and that a
word corrected without any other write keeps its decoded value.

For poisoned words the checker keeps its own taint flag per word, from its
own decode of the stored codeword and from the load requests at the ports.
It asserts that a trim-bus output never changes in the cycle after its word
was tainted, and that the driver's write enable of a tainted word stays low
except for a load. It checks the enable rather than the stored codeword,
because a testbench flip may change a poisoned word.
