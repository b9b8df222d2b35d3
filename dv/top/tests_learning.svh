// Learning build tests at the top level
