// Link sessions, credit exchanges and non-posted progress under posted streams
