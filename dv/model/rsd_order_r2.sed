s/^  RQ_DEPTH    : 2;$/  RQ_DEPTH    : 3;/
s/^  RQ_RESERVED : 1;\(.*\)$/  RQ_RESERVED : 2;\1/
s/^  WQ_DEPTH    : 2;$/  WQ_DEPTH    : 3;/
s/^  MAX_REQ     : 4;$/  MAX_REQ     : 5;/
s/^    issued < MAX_REQ & !ar.valid & (m0 | m1) & (p = 0 | (m0 \& m1))$/    issued < MAX_REQ \& !ar.valid \& p = 0 \& m0 \& !m1/
s/^ruleset k : 0..4 do$/ruleset k : 3..4 do/
