s/^  return q\[p\]\.wr\[w\]\.owed = 0;$/  return true;/
