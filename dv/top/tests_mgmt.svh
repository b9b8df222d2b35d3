// Management path, resets and host interface tests at the top level
