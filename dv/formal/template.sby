[options]
mode {mode}
depth {depth}
timeout {timeout}
vcd_sim on

[engines]
{engine}

[script]
read_slang {sources} --top {top}
prep -top {top}
