Nainsook-KBD microarchitecture
==============================

The detector is a fixed schedule. A vector is admitted at most once every four
cycles and, once admitted, runs through every unit on a timetable that does
not depend on its data, its context or backpressure. The output buffer's free
entries are the only admission credit, so nothing after admission can stall.

.. code-block:: text

   APB ----------> nks_ctx: registers, loader, ring of 8 slots, per-row tables
   context AXIS -->   |              |                    |
   vector AXIS --> admission --> nks_babai ----+--> lane 0 .. lane E-1 --> nks_llr --> nks_out --> LLR AXIS
                   (bind, credits) (C, thresholds)  per level: expand -> merge -> cancel

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Instances (large build)
     - Job
   * - nks_ctx
     - 1
     - APB registers, context loader and header checks, slot ring, per-row tables, vector input buffer, binding, credits and admission spacing
   * - nks_babai
     - 1
     - successive-cancellation pre-pass, Babai symbols, partial distances, C and thresholds; forms the root of the search
   * - nks_expand
     - 8 per lane
     - slicer by sixteen point comparators beside sixteen subtractors, the two zig-zag sides of each parent, squares and forward differences
   * - nks_merge
     - 8 per lane
     - two frontier banks, sorted key array, parent state file, one survivor per cycle
   * - nks_cancel
     - 7 per lane
     - next-row value and up to four scheduled product terms for each survivor
   * - nks_llr
     - 1
     - first-seen capture per lane and one shared finalizer
   * - nks_out
     - 1
     - 64-entry output buffer behind the RAM wrapper, credit return, slot release

Lanes
-----

Vector ``n`` receives the identifier ``vid = n mod 64``, which is also its
output buffer entry. It runs on lane ``vid mod E`` and uses bank
``(vid / E) mod 2`` of that lane's merge units. A lane is a chain of L
levels, and level ``d`` handles row ``j = L - d``. Consecutive vectors of one
lane are at least ``4E`` cycles apart, which equals K max in both builds, so
every merge bank fills one vector while its twin retires the previous one.

Streams and tokens
------------------

Between levels a vector is a burst of slots on consecutive cycles. The root
burst into level 1 has one slot. Every merge emits exactly K max slots per
vector, and empty slots keep the schedule when fewer paths survive. Each slot
carries the path metric, the decided symbols by row and the partially
cancelled values by row. The value of the row a level works on is always
complete when the slot enters that level. A merge bank stores, for each
parent, only the symbols of the rows above its own and the values of the rows
below it, which are all that cancel, the later levels and the LLR unit read.
The survivors it emits carry zero in every other symbol and value.

A token travels with slot 0 of each burst. It carries the vector identifier,
the slot, tag, TLAST, the error flag, K, the Babai symbols, C and the
threshold of every row. Level 1 receives its token straight from the Babai
unit, after the root, because the thresholds need the whole Babai pass. An
error vector runs the full schedule with every slot empty.

Per-row tables
--------------

The loader builds, for every slot and row, the exact multiples ``r * k`` for
k = 1 to 16 of the raised diagonal ``r = max(16, R_kk)`` (odd k are points,
even k are midpoints), the step ``8 r^2`` at its full 33 bits, the column of
raw R entries above the diagonal, the multiples of the sub-diagonal entry by
every odd symbol, the threshold coefficient, the row's modulation and its
active flag. All multiples are formed with shifted adds as the beats arrive.
The tables are flip-flops and stay stable from the cycle a slot is loaded
until it is freed.

No table is read on the path of a slot. Every burst into expand, cancel and the
LLR capture is preceded by a slot announcement (``nks_ann_t``), which is
asserted in the cycle before slot 0 and carries the token's vid and slot. Each stage that reads a table latches the
slice of the announced slot in that cycle and uses only its latched copy for
the whole burst. The latch belongs to the stage and not to the unit, because
the stages of one unit can hold different vectors in the same cycle. Expand's
three stages span the first two cycles of the next burst, and the LLR
finalizer works for eight cycles against a four-cycle vector window. Expand
latches in its slicer stage and passes the step and the constellation size on
with the data, cancel latches in its single stage, and the LLR capture
latches the context fields that it hands to the finalizer with the vector.
The merge banks read no table, because K and the thresholds travel in the
token.

.. list-table::
   :header-rows: 1

   * - Stream
     - Announced by
     - Cycle of the announcement
   * - root, into level 1
     - nks_babai
     - admission cycle, one cycle before the root token
   * - survivors of a level
     - nks_merge
     - first retire cycle of the bank, one cycle before the output register
   * - parents of the next level
     - nks_cancel
     - the survivor announcement delayed by one cycle, as the token is

A vector is admitted only when its slot is loaded. The loader writes no table
of a slot after the cycle in which it opens the slot, and the slot counts as
loaded from the next cycle. The root announcement follows the admission
decision by one cycle, so the tables have been complete for at least one
cycle when it reads them.

Metric arithmetic
-----------------

Residuals are exact. Expand forms ``e = b - r s`` for every point from the
exact S value and the exact multiples, and only the square is quantized: a
child's metric is its parent's plus ``floor(e^2 / 64)``. Each zig-zag side
carries the wide sum ``W = parent * 64 + e^2`` of its head at 31 bits,
saturating at ``2^30``, and its forward difference. The merge bank advances a
side by adding the difference to ``W`` and ``8 r^2`` to the difference, and
takes the child's metric as ``W`` shifted down by six, so the low bits are
never lost between children. Expand also forms the metric of each parent's
second child and the sums of each side's first child after the first two,
from the two squares in its third stage, so the bank's fill cycle holds no
adder. Its second stage leaves each square as two rows, the squares of the
operand's high and low halves side by side and their cross product, which
the third stage's adders take directly, because a whole square's carry
chain in the second stage leaves the large build no margin at 480 MHz.
Differences are formed at full signed width
from unsaturated squares and clamped only afterwards, and only sums of
non-negative terms saturate. The Babai unit uses the same increments, so its
partial distances equal the search's metrics for the same path.

Cancellation schedule
---------------------

The cancel unit of the level for row ``j`` forms the next row's value by one
lookup in the sub-diagonal multiples and one subtraction. Every other product
term ``R_ik s_k`` (``k >= i + 2``) is applied exactly once, at a level whose
row lies between ``i + 2`` and ``k``, so its symbol is already decided and row
``i`` is complete before the level for row ``i + 1`` needs it. A term applied
below the level of its own symbol takes the symbol from the path
(``node.sym[k]``). Only ``s[j]`` is exact at the input of the level for row
``j``. No level applies more than four terms per survivor, and no row receives
more than two terms in one level, which limits each row's adder tree to eight
operands. The package holds the table below (``cancel_terms``), and the lane
checks it at elaboration.

The merge unit's output register holds, beside each survivor, a one-hot copy
of every row's symbol (one bit per odd symbol, none for zero). Cancel selects
the sub-diagonal multiple and the shifted copies of each term by AND-OR over
these bits, so no symbol decode or wide fan-out sits between the register and
the adders. Each row's operands are summed in carry-save form, and one
parallel-prefix adder per row ends the stage.

.. list-table::
   :header-rows: 1

   * - Level row
     - Terms (i, k), large build
     - Terms (i, k), small build
   * - 7
     - (5, 7) (4, 7) (3, 7) (2, 7)
     -
   * - 6
     - (4, 6) (3, 6) (2, 6) (1, 7)
     -
   * - 5
     - (3, 5) (2, 5) (1, 6) (0, 7)
     -
   * - 4
     - (2, 4) (1, 4) (1, 5) (0, 6)
     -
   * - 3
     - (1, 3) (0, 3) (0, 5)
     - (1, 3) (0, 3)
   * - 2
     - (0, 2) (0, 4)
     - (0, 2)
   * - 1
     - none
     - none

Timing
------

.. list-table::
   :header-rows: 1

   * - Unit
     - Latency in cycles
   * - nks_cancel
     - 1
   * - nks_expand
     - 3
   * - nks_merge, last input slot to first output slot
     - 2
   * - nks_babai, to the token
     - 12

A level therefore costs K max cycles of retire plus five cycles of
transition. The measured end-to-end latency of each build is given in the
README, with the make target that measured it.
