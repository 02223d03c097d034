`verilator_config

// settings words carry fields for every stage, and each stage reads only its own
lint_off -rule UNUSEDSIGNAL -file "*/hdfe_*.v" -match "*act_grp*"

// abort is the adaptation engine's cancel pulse, named as in its interfaces
lint_off -rule SYMRSVDWORD -file "*/hdfe_*.v" -match "*'abort'*"
