s/^  return Same(x, grant1) | Same(x, grant2);$/  return Same(x, grant1);/
