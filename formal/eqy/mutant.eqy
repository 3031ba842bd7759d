[gold]
read_slang -D SYNTHESIS @GOLD_FILES@ --top @TOP@
prep -top @TOP@

[gate]
read_slang -D SYNTHESIS @GATE_FILES@ --top @TOP@
prep -top @TOP@

@MATCH@

[strategy sat]
use sat
depth 14

[strategy sby]
use sby
depth 14
engine smtbmc yices
