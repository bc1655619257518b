SymbiYosys proofs of the landed units and a Verilator run of the same properties, described in the Formal proofs chapter; run them with `make formal`.
