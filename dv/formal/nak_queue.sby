# NAK queue: no duplicate, no lost or corrupted entry, never over its depth (unbounded, k-induction)

[options]
mode prove
multiclock off
depth 3

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_replay_nak_queue.sv lmg_formal_nak_queue.sv --top lmg_formal_nak_queue
prep -top lmg_formal_nak_queue

[files]
--pycode-begin--
# Sources by absolute path from this file's folder, so that the proof runs from any directory
import os
root = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "..")
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_replay_nak_queue.sv", "dv/formal/lmg_formal_nak_queue.sv"):
    output(os.path.normpath(os.path.join(root, name)))
--pycode-end--
