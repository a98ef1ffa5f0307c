# NAK queue: no duplicate, no lost or corrupted entry, never over its depth (unbounded, k-induction)

# Unbounded proof by k-induction, split into tasks. The order tasks prove the order invariants and
# the counters, one task for the cycles without a trim or with a clear, and one for each number of
# entries a trim drops. The entry task takes the order invariants as proved and proves the watched
# sequence against its reference. Every induction closes at depth 1. The base cases run to step 3
# (order) and step 5 (entry), and the reach task covers a full queue, its whole trim and a pick
# behind the head by step 9.

[tasks]
order_hold order
order_drop0 order
order_drop1 order
order_drop2 order
order_drop3 order
order_drop4 order
order_drop5 order
order_drop6 order
order_drop7 order
order_drop8 order
entry
reach

[options]
order: mode prove
order: depth 4
entry: mode prove
entry: depth 6
reach: mode cover
reach: depth 12
multiclock off

[engines]
smtbmc bitwuzla

[script]
order_hold: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=-1 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop0: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=0 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop1: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=1 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop2: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=2 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop3: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=3 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop4: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=4 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop5: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=5 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop6: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=6 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop7: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=7 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
order_drop8: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=1 -G TrimDrop=8 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
entry: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=0 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
reach: read_slang -D SYNTHESIS -D FORMAL -G OrderPart=0 lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
prep -top lmg_formal_nak_queue

[files]
--pycode-begin--
# Sources by absolute path from this file's folder, so that the proof runs from any directory
import os
root = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "..")
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_replay_nak_queue.sv", "dv/formal/lmg_formal_nak_queue.sv"):
    output(os.path.normpath(os.path.join(root, name)))
--pycode-end--
