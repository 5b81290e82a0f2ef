s/^    if x != w & q\[p\]\.wr\[x\]\.valid & InRmw(p, x) & !q\[p\]\.wr\[x\]\.rmw & q\[p\]\.wr\[w\]\.older\[x\] then$/    if false then/
