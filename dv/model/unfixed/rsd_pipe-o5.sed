s/^          elsif tail\[rd\[e\]\.id\] = drain then$/          elsif false then/
