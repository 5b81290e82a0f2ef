s/^  return wr\[w\]\.owed = 0;$/  return true;/
