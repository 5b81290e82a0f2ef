s/^  return q\[p\]\.wr\[w\]\.waw\[c\]\[x\];$/  return true;/
