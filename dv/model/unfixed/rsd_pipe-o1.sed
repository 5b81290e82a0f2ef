s/^  return wr\[w\]\.waw\[c\]\[x\];$/  return true;/
