// slang waivers, one a line, each with its reason on that line; none needed so far
