s/^  return Same(x, grant1) | Same(x, grant2);$/  return Same(x, grant1);/
s/^ruleset s : Scen do$/ruleset s : 4..4 do/
