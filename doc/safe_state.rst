Safe-state unit
===============

The safe-state unit (``mrw_safe_state``) latches the fault, records its
cause, freezes the trim driver and the engines, and asks the driver for a
default load of every channel. It is a single register stage behind its
causes, so every action is visible in the cycle after the cause.

Causes
------

A cause is present in a cycle when ``ls_safe_mismatch`` is high or any of the
five uncorrectable-word reports has ``valid`` set. When several are present
in one cycle, the recorded one is the first in this order:

======== ======================== ================ =============================
Priority Input                    ``cause``        Location recorded
======== ======================== ================ =============================
1        ``ls_safe_mismatch``     1 lockstep       active set point, channel 0,
                                                   index 0
2        ``drv_safe_active_ue``   3 active word    from the report
3        ``store_safe_ue``        2 shadow word    from the report
4        ``drv_safe_dflt_ue``     4 default table  from the report
5        ``regs_safe_dflt_ue``    4 default table  from the report
6        ``regs_safe_mrt_ue``     5 MR table       from the report
======== ======================== ================ =============================

Entry
-----

Entry happens in a cycle t where a cause is present and either the fault is
not latched or ``regs_safe_clear`` is high. In cycle t + 1:

* ``safe_fault`` and ``safe_drv_freeze`` are high, and stay high until a
  clear;
* ``safe_drv_load_dflt`` and ``safe_regs_fault_set`` are high for one cycle;
* ``safe_regs_fault_info`` holds the cause of cycle t;
* ``safe_regs_valid_clr`` is high for one cycle with the set point active in
  cycle t and every set point active in cycles t - 8 to t - 1.

``safe_fault`` also drives the ``fault`` port and ``safe_eng_abort``, so both
engines are held at their reset values while the fault is latched. The
response filter takes the same signal: its first cycle is a stop, and while
it is high every owed response is stale (*Response filter*).

A cause while the fault is already latched changes nothing, except that a
shadow-word report always clears the valid bit of the set point in its
``fsp`` field (in the next cycle, entry or not). That bit is also added to
the entry mask.

Shadow repair
-------------

Every ``store_safe_ue`` report with ``valid`` set in cycle u is repeated on
``safe_store_repair`` in cycle u + 1, whether or not it causes an entry and
whatever the state of the fault latch. The store then rewrites the failing
word with the encoded reset value of its kind in that cycle. A second bad
word found while the fault is held is therefore repaired as well, and a clear
followed by a retrain of the owning set point recovers without a reset.

===================== === =========== ==================================================
Port                  Dir Type        Meaning
===================== === =========== ==================================================
``safe_store_repair`` out ue_report_t one-cycle ``valid`` per shadow report, with the
                                      report's ``fsp``, ``ch`` and ``index``, to
                                      ``mrw_trim_store``
===================== === =========== ==================================================

Reports arrive at most one per cycle and each is passed on in its own cycle,
so nothing is queued here. Default-table words are repaired inside the
register file and need nothing from this unit.

Clear
-----

A ``regs_safe_clear`` pulse in a cycle with no cause drops ``safe_fault`` and
``safe_drv_freeze`` and zeroes ``safe_regs_fault_info`` in the next cycle. A
clear in a cycle with a cause is an entry, with the new cause recorded and
every entry pulse repeated.

Latency
-------

The counts below start at the cycle of the first differing engine output
(lockstep) or of the report (stores), and end at the cycle in which the
trim bus shows the defaults.

==================================== ===== =======================================
Step                                 Cycle Note
==================================== ===== =======================================
first differing output of engine A   d
engine B's copy compared             d + 2 A's output two cycles late
group difference registered          d + 3
``ls_safe_mismatch``                 d + 4
``safe_drv_load_dflt``, freeze       d + 5
defaults in the active bank          d + 6 driver writes at the end of d + 5
trim bus                             d + 7 trim flops follow the bank
==================================== ===== =======================================

An upset in engine B is compared at the cycle of its first differing output,
two cycles sooner. An uncorrectable-word report in cycle u gives
``safe_drv_load_dflt`` in u + 1 and the trim bus in u + 3. The last two rows
depend on the trim driver's own timing. Both counts are far inside the
64-cycle limit, and the bound checker allows 59 cycles from the rise of
``fault``.

History
-------

An eight-deep shift register holds the active set point of each of the last
eight cycles as a one-hot mask. It resets to empty masks, which is safe
because set point 0, the active set point at reset, is in the mask through
the current active set point.

Decisions not fixed by the specification
----------------------------------------

* A lockstep cause records the active set point, channel 0 and index 0.
* Default-table reports from the driver rank above those from APB reads.
* Later causes while latched neither pulse the load again nor change
  ``FAULT_INFO``, and the interrupt is set only at entry.
* A clear zeroes ``FAULT_INFO``.
* A shadow-word report clears the owning set point's valid bit on every
  report, to support recovery after the failing word has been repaired.
* Every shadow-word report is sent back as a repair, also while the fault is
  latched and also in a cycle with a clear.
