s/^              if rd\[x\]\.wait\[c\] >= COPY_WAIT then hold\[c\] := true; endif;$//
