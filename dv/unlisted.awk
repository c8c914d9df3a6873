# Failed tests of a test log that no known issue covers

/^RESULT .*: FAIL/ {
  name = substr($0, 8, index($0, ":") - 8)
  failed[name] = 1
}

/^KNOWN ISSUE / {
  name = substr($0, 13, index($0, ":") - 13)
  known[name] = 1
}

END {
  for (name in failed)
    if (!(name in known)) print name
}
