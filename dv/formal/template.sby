[options]
mode {mode}
depth {depth}
timeout {timeout}

[engines]
{engine}

[script]
read_slang {sources} --top {top}
prep -top {top}
