s/ | war\[c\]\[x\]; endfor;$/; endfor;/
s/ | waw\[c\]\[x\]; endfor;$/; endfor;/
