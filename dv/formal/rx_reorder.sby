# Receive reorder unit, in-order delivery with no gap and no repeat, and release only on a passing
# verdict, which is a free input

# Unbounded proof by k-induction. The depth only sets the base case, which reaches a drain from
# the reorder RAM (store, store, drain, presentation) with a few cycles to spare. The unit is
# proved once without the in-order check and once with it (Sec).

[tasks]
plain
check

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
plain: read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_rx_reorder.sv lmg_formal_rx_reorder.sv --top lmg_formal_rx_reorder -G Sec=0
check: read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_rx_reorder.sv lmg_formal_rx_reorder.sv --top lmg_formal_rx_reorder -G Sec=1
prep -top lmg_formal_rx_reorder

[files]
--pycode-begin--
# Take the sources relative to this file, so that the proof runs from any clone and folder
import os
here = os.path.dirname(os.path.abspath(sbyfile))
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_rx_reorder.sv", "dv/formal/lmg_formal_rx_reorder.sv"):
    output(os.path.normpath(os.path.join(here, "..", "..", name)))
--pycode-end--
