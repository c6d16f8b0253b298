# Waived mutants

These are deliberate test faults that no test kills and no proof in CI
settles. At most two rows of the table may be waived.

| Row | Unit | Reason |
| --- | --- | --- |
| 5 | cfg | The reset value of `need_reg` is never read: the NS_CREATE decode writes it before any state that reads it (capacity check, extent drain, table build). A bounded miter of `bft_cfg` and its mutant from reset found no difference up to depth 14 before it was stopped, and the full k-induction needs the RAM state of both copies matched, which is not set up (`dv/mutants/eqv/5`, `bash dv/mutants/eqv/run.sh 5`). |
