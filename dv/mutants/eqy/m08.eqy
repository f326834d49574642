# Assertions are dropped on reading, while their bookkeeping registers stay in the netlist.
[gold]
read_slang -I @GOLD@/rtl/common @GOLD@/rtl/common/inu_pkg.sv @GOLD@/rtl/stg/inu_stg_queue.sv --top inu_stg_queue
prep -top inu_stg_queue

[gate]
read_slang -I @GATE@/rtl/common @GATE@/rtl/common/inu_pkg.sv @GATE@/rtl/stg/inu_stg_queue.sv --top inu_stg_queue
prep -top inu_stg_queue

[strategy sat]
use sat
depth 5
