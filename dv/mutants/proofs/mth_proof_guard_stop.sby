# mcy's equivalence test runs this in its task folder, beside the mutated
# miter that create_mutated.sh writes from the design of the mcy project.
[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_rtlil mutated.il
prep -top mth_proof_guard_stop

[files]
mutated.il
