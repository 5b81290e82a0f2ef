s/^              q\[pp\]\.rd\[ee\]\.head := true;$/              q[pp].rd[ee].head := false;/
