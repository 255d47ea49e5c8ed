# Row 74 on the word check, read with the position tables it instantiates
[gold]
read_slang -I @GOLD@/include -F @GOLD@/ekt_engine.f --top ekt_word_check
prep -flatten -top ekt_word_check
memory_map
opt_clean

[gate]
read_slang -I @GATE@/include -F @GATE@/ekt_engine.f --top ekt_word_check
prep -flatten -top ekt_word_check
memory_map
opt_clean

[strategy sat]
use sat
depth 3
