# Transmit credit: conserved per VC, never negative, never over the peer's free space, across re-initializations (unbounded, k-induction)

[options]
mode prove
multiclock off
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL lmg_pkg.sv lmg_tx_pkg.sv lmg_tx_credit.sv lmg_formal_tx_credit.sv --top lmg_formal_tx_credit_steps
prep -top lmg_formal_tx_credit_steps
# Start every register of the unit at zero, its reset value, so that no reset input is free in
# the induction step
setundef -zero -init

[files]
--pycode-begin--
# Sources by absolute path from this file's folder, so that the proof runs from any directory
import os
root = os.path.join(os.path.dirname(os.path.abspath(sbyfile)), "..", "..")
for name in ("rtl/lmg_pkg.sv", "rtl/lmg_tx_pkg.sv", "rtl/lmg_tx_credit.sv",
             "dv/formal/lmg_formal_tx_credit.sv"):
    output(os.path.normpath(os.path.join(root, name)))
--pycode-end--
