[gold]
read_rtlil gold_unit.il
rename gold_unit equiv_unit

[gate]
read_rtlil gate_unit.il
rename gate_unit equiv_unit

[strategy sat]
use sat
depth 5
