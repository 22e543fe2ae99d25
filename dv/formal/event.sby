[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang tw_pkg.sv tw_item_cursor.sv tw_frame_merger.sv tw_formal_event.sv --top tw_formal_event
prep -top tw_formal_event

[files]
src/tw_pkg.sv
src/tw_item_cursor.sv
src/tw_frame_merger.sv
src/tw_formal_event.sv
