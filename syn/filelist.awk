# entries of a file list, one a line, with nested -f lists expanded
function expand(path, line, count, words, position) {
  while ((getline line < path) > 0) {
    sub(/(\/\/|#).*/, "", line)
    count = split(line, words)
    for (position = 1; position <= count; position++) {
      if (words[position] == "-f") {
        position++
        expand(words[position])
      } else {
        print words[position]
      }
    }
  }
  close(path)
}

BEGIN {
  expand(ARGV[1])
}
